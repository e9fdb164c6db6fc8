Trace port and programmable replicator
======================================

``idl_tport`` is the digital side of a parallel off-chip trace port: it serializes the funnel
stream (:doc:`stream`, Funnel stream) onto 1 to ``TP_MAX_W`` data pins with data on both edges
of the port clock ``tp_clk``. The SoC's double-data-rate output cells and pads drive the pins
and the forwarded clock; they are not part of the block. The replicator ``idl_repl`` gains a
third output for the port and, per output, a source filter. Registers are frame 10
(``FRAME_TPORT``), in the trace domain.

``TP_MAX_W`` is a parameter of ``idl_dts``: 16 in the main configuration, 4 in the smallest
(a power of two, 4 to 16, checked at elaboration).

.. contents::
   :local:

Function
--------

* The port takes the replicator's third output through a dual-clock FIFO into ``tp_clk`` and
  drives, per ``tp_clk`` cycle, ``tp_data_rise_o[TP_MAX_W-1:0]`` (first half of the cycle),
  ``tp_data_fall_o[TP_MAX_W-1:0]`` (second half), ``tp_ctl_rise_o``, ``tp_ctl_fall_o`` and
  ``tp_clk_en_o`` (the forwarded clock runs in this cycle).
* Active width ``w`` = 1, 2, 4, 8 or 16 pins (``TP_CTRL.WIDTH``, at most ``TP_MAX_W``).
* Two framings: **continuous** (no control pin; idle time carries padding; alignment and
  trigger patterns in the data) and **control pin** (the control pins mark data beats).
* A trigger (the trigger unit's trigger or a software trigger) is marked on the port; the
  port can stop a programmed number of bytes after it.
* Stop with flush: every source is flushed through the funnel and the port sends every word
  up to the flush point, then stops (exact drain).
* A pattern generator for board bring-up replaces the stream while selected.
* Status: data bytes sent, trigger seen, stopped and why.

Clock domains
-------------

.. list-table::
   :header-rows: 1

   * - Part
     - Clock
     - Content
   * - trace side
     - ``trace_gclk`` (trace domain)
     - frame 10 (``idl_tport_regs``), the FIFO write side, the replicator and its filters
   * - port root
     - ``tp_rgclk``: ``tp_clk_i`` after the root gate in ``idl_pwr``
     - the enable synchronizer, the idle and wake registers of the idle gate, the status
       snapshot crossing
   * - port
     - ``tp_gclk``: ``tp_rgclk`` after the idle gate in ``idl_pwr``
     - FIFO read side, framing, serializer, pattern generator, output registers

``tp_clk`` is asynchronous to every other clock (200 MHz target). Its reset ``tp_rst_n`` comes
from ``rst_ni`` through an ``idl_rst_sync`` on ``tp_clk_i``, like every other domain.

Crossings, each through a common cell (:doc:`common_cells`):

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Cell
   * - funnel words and the flush marker (``W + 1`` bits, 16 entries)
     - trace to port
     - ``idl_fifo_async``
   * - ``TP_CTRL.EN``
     - trace to port root
     - ``idl_sync_2ff``
   * - trigger (hardware or software)
     - trace to port
     - ``idl_sync_pulse``
   * - ``tp_on`` (the port sees EN), ``tp_run`` (the port takes words), ``tp_drained``
     - port to trace
     - ``idl_sync_2ff``
   * - status snapshot ``{flags, bytes}``
     - port root to trace
     - ``idl_cdc_req_ack``, repeated as soon as the previous transfer completed
   * - quasi-static configuration (below)
     - trace to port
     - none: rule in Registers

Structure
---------

::

   trace domain                                         |  tp_clk domain
   funnel -> idl_repl --+--> on-chip sink              |
             (parse,    +--> memory-sink FIFO          |
              stage,    +--> idl_fifo_async ------------->  idl_tport_tx -----> tp_data_rise/fall
              fork,          16 x {marker, word}        |   (word select:      tp_ctl_rise/fall
              flush)                                    |    data, patterns,   tp_clk_en
                  ^                                     |    fill; serializer;
   regs -> idl_tport_regs -- config, EN, trigger ------>|    idl_tport_pat)
             (frame 10)  <-- snapshot, tp_on/run/drained|

* ``idl_tport`` (unit top, ``rtl/tport``): ``idl_tport_regs``, the FIFO, the crossings and
  ``idl_tport_tx``; ``idl_tport_pkg`` holds the register map, fields and pattern constants.
* ``idl_tport_tx``: the word-slot decision (Framing), the serializer and the output
  registers. ``idl_tport_pat``: the pattern generator.
* ``idl_repl`` (``rtl/msink``): the stage, the fork and the flush merge; ``idl_repl_parse``:
  the stream parser and the filters (Replicator).

Pin mapping and bit order
-------------------------

The port sends a **bit stream**: bit ``8k + i`` of the stream is bit ``i`` of byte ``k``
(least significant bit first), bytes in stream order (byte 0 of a word first). Each
``tp_clk`` cycle carries two **beats** of ``w`` stream bits: the rise beat, then the fall
beat. In beat ``n`` (counted over both edges), pin ``j < w`` carries stream bit ``n w + j``:

* ``tp_data_rise_o[j]`` = stream bit ``2 m w + j`` and ``tp_data_fall_o[j]`` = stream bit
  ``2 m w + w + j`` in the ``m``-th cycle of a word sequence;
* pins ``j >= w`` are driven 0 on both edges.

Examples: at ``w = 16`` the rise beat carries bytes 0 and 1 (pins 0 to 7 byte 0), the fall
beat bytes 2 and 3; at ``w = 4`` the rise beat carries the low nibble of a byte and the fall
beat its high nibble; at ``w = 1`` a byte takes four cycles, bit 0 first on the rise edge.

The port moves whole **port words** of ``W = FUNNEL_W`` bits; a word takes ``W / (2w)``
cycles (2 at ``W`` 64 and 16 pins, 32 at ``W`` 64 and 1 pin) and always starts on a rise
beat. The next word follows in the next cycle, without a gap.

Pin timing: every output is a register of ``tp_gclk`` (launched on the rising edge). The SoC's
DDR cell drives ``*_rise_o`` while the forwarded clock is high and ``*_fall_o`` while it is
low; ``tp_clk_en_o`` high means the forwarded clock pulses in that cycle. ``tp_clk_en_o`` is
high while the port is enabled (the synchronized ``TP_CTRL.EN``) and low otherwise. While the
port is disabled every output is 0. Every output is also forced to 0 while ``tp_rst_n`` is low
(an AND with the synchronized reset, so the pins are known from reset even before
``tp_clk`` runs).

Framing
-------

At each **word slot** (the cycle in which the serializer starts a new word, or, in control-pin
framing, a one-cycle slot when no data is sent), the port chooses what to send, in this order
of priority:

#. a pattern already started continues (continuous framing: all its words back to back);
#. the port is stopped, or not yet started: idle;
#. a trigger is pending and not yet marked: the trigger marker;
#. the FIFO holds the flush marker: it is taken (no word sent for it), the port becomes
   stopped (flush), and the slot is idle;
#. the FIFO holds a word: the alignment sync if one is due (after an idle gap, or once
   ``TP_SYNC_PERIOD`` data bytes have been sent since the last sync or trigger marker), else
   the data word (taken from the FIFO);
#. otherwise idle.

"Idle" means: in continuous framing, the idle pattern if the last pattern sent was not an idle
pattern (the start of a gap), else a fill word; in control-pin framing, one idle cycle. The
state "in a gap" is set by the idle pattern (and at start; in control-pin framing by every idle
slot) and cleared by the sync pattern and the trigger marker; a gap therefore always ends with
a sync pattern (or a trigger marker) before the next data word. At start the port sends fill
words (continuous framing) until the first word arrives; the first pattern is then a
``TP_SYNC``.

Continuous framing (``TP_CTRL.CTL`` 0)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The control pins are 0. Every beat carries stream bits; the stream is a sequence of port words:

* **data word**: a funnel word as the replicator's port output gives it;
* **fill word**: ``W / 8`` bytes of ``FUN_PAD`` (0x00);
* **pattern**: ``TP_PAT_BYTES`` = 48 bytes (6 words at ``W`` 64, 12 at ``W`` 32): bytes 0 to
  46 are 0xFF, byte 47 is the terminator ``T``, which says what the pattern is:

  .. list-table::
     :header-rows: 1

     * - Pattern
       - ``T``
       - Meaning
     * - ``TP_SYNC``
       - 0x02
       - alignment sync: the next data word follows the last data word before the pattern,
         or, after a gap or at the start, is the first word after it
     * - ``TP_IDLE``
       - 0x04
       - the data stops here: the words up to the next pattern are fill words and carry no
         trace data
     * - ``TP_TRIG``
       - 0x08
       - trigger marker: the trigger reached the port between the data word before it and the
         data word after it; it also aligns like ``TP_SYNC``

**Why no stream data can be taken for a pattern.** The longest run of 0xFF bytes that the
funnel stream can hold is 46 bytes: the timestamp and payload bytes of one packet (at most
``MAX_PKT_BYTES - 2`` = 38; the byte before them is the length byte, at most 32, whose top
bits are 0) followed by one funnel sync frame (8 bytes at a word boundary), after which a
source-ID byte (0xF0 to 0xF8) comes; a packet header byte (0x10 to 0xAF) separates packets and
a sync frame never follows a sync frame. Counting bits, a run of 1 bits in stream data is at
most 46 x 8 + 3 = 371 bits (an ID byte adds at most three low 1 bits, the length byte none).
Fill words and replaced bytes are 0x00. A pattern holds 47 x 8 = 376 consecutive 1 bits
followed by the terminator's bit 0, which is 0 in every terminator. So: **a run of at least
376 one bits, ended by a 0 bit, only occurs in a pattern, and that 0 bit is bit 0 of the
terminator byte**; the capture device finds the byte and word alignment from it (the
terminator is the last byte of a port word) and the kind from the terminator. Data bytes
before a pattern that end in 1 bits only lengthen the run. The rule ties the pattern length
to ``MAX_PKT_BYTES`` and ``SYNC_FRAME_BYTES`` (``idl_tport_pkg``): a longer packet would need
a longer pattern.

**Decoding.** The funnel stream of the port is the concatenation, in order, of the data words;
a decoder drops the patterns and every word from a ``TP_IDLE`` pattern to the next pattern.
A decoder that is aligned reads word by word. A run of all-ones words ends at the first word
that is not all ones; when that word holds 0xFF in every byte but its top byte, the top
byte's bit 0 is 0, and at least ``PW - 1`` all-ones words precede it (``PW`` = 6 at ``W`` 64,
12 at ``W`` 32), the pattern is that word and the ``PW - 1`` words before it, and any
all-ones words before those are data words (a funnel sync frame can fill a data word with
0xFF); otherwise every word of the run is a data word.
Because the port stops only between words and every pattern is whole words, the data words are
exactly the replicator's port-output words, in order, none lost or repeated, and the funnel's
own sync frames stay word aligned in it.

Control-pin framing (``TP_CTRL.CTL`` 1)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

* A **data beat** has its control pin at 1 (``tp_ctl_rise_o`` for the rise beat,
  ``tp_ctl_fall_o`` for the fall beat) and carries stream bits of a data word. Data words
  are sent whole, so both beats of a cycle have the same control value.
* An **idle cycle** has both control pins 0 and all data pins 0.
* The **trigger marker** is one cycle with both control pins 0 and every active data pin 1
  on both beats.
* The **alignment sync** is one idle cycle. After any cycle with the control pins at 0 the
  next data beat starts a funnel word, so a capture device aligns at the first cycle with the
  control pins at 0.
* Fill words and patterns are not sent; "idle" is an idle cycle per slot.

Counting and throughput
^^^^^^^^^^^^^^^^^^^^^^^

``TP_BYTES`` counts ``W / 8`` per data word sent. The sync period counts data bytes: a sync is
due once the count since the last ``TP_SYNC`` or ``TP_TRIG`` reaches ``TP_SYNC_PERIOD``
(rounded down to a whole word). With the reset period of 8192 bytes at ``TP_MAX_W`` = 16 and
``W`` = 64, a period is 1024 data words and one 6-word pattern, so 99.4 % of the beats carry
trace data while the FIFO never runs empty; in control-pin framing one idle cycle per 2048
cycles. The port sends one word per ``W / (2w)`` cycles with no bubble between words (one word
every cycle at ``W`` 32 and 16 pins, which the FIFO's read side sustains).

The port is slower than the funnel, so an enabled port back-pressures it. Main configuration:
the funnel writes 64 bits per 400 MHz cycle, 3.2 GB/s; the port moves 2 x 16 bits per 200 MHz
cycle, 6.4 Gbit/s = 800 MB/s, a quarter. Smallest: 1.6 GB/s against 2 x 4 bits at 200 MHz =
200 MB/s. With the port enabled and its filter passing sources that together produce more
than the port's rate, the FIFO fills and the replicator holds the funnel (and with it the
other outputs); the sources' FIFOs fill and the encoders emit ``OVERFLOW`` (no word is lost
downstream of them). The port filter (Replicator) is the means to fit the port's rate.

Trigger and stop
----------------

The trigger is the trace-domain trigger pulse that the on-chip sink takes (``sink_trig``) or a
write of 1 to ``TP_TRIGGER``. It crosses into the port domain through an ``idl_sync_pulse``
(3 to 4 port cycles). The first trigger that arrives while the port runs (enabled, started,
not stopped) is marked at the next word slot (``TP_TRIG``, or the marker cycle in control-pin
framing) and sets ``TP_STATUS.TRIGGERED``; later triggers are ignored until ``EN`` rises again.
A trigger that arrives while the pulse synchronizer is still busy with an earlier one (within
about 3 trace plus 3 port cycles) is dropped.

**Stop after the trigger** (``TP_CTRL.TRIG_STOP`` 1): after the marker the port sends
``ceil(TP_POST_COUNT / (W/8))`` more data words (0 with a count of 0), then stops
(``STOPPED``, ``STOP_TRIG``). The funnel is not flushed for this stop.

**Stop with flush** (write ``TP_CTRL`` with ``EN`` 1 and ``STOP`` 1 while the port runs and no
stop is pending): the replicator flushes every enabled funnel input with SYNC (it merges the
request with those of the two sinks, Replicator). When the funnel's flush completes, the
replicator writes a flush marker into the port's FIFO behind every word that left the funnel
before the completion. The port sends every data word ahead of the marker, takes the marker,
and stops (``STOPPED``, ``STOP_FLUSH``). ``TP_CTRL.STOP`` reads 1 from the write until the
trace side sees the port stopped or ``EN`` falls.

**Stopped.** The port sends idle (a ``TP_IDLE`` pattern, then fill words; or idle cycles) with
``tp_clk_en_o`` high while ``EN`` stays 1, and discards every word the FIFO still delivers. The
replicator's port output is disabled while the port does not take words (Replicator), so a
stopped port never holds back the funnel. A new capture needs ``EN`` 0 then 1.

**Disable.** Clearing ``EN`` stops the port at once (the word being sent is cut, 2 to 3 port
cycles after the write) and discards the FIFO's contents; use a stop first for a clean end.
``TP_BYTES`` then counts the cut word as sent: the data word in the serializer when the port
sees ``EN`` low, also one taken at the last word slot whose first beat never reached the pins.
A capture device cannot always tell the data words at the end of such a capture: in
continuous framing a run of all-ones words that no other word ends may be data words (a
funnel sync frame fills whole words with 0xFF) or the first words of a pattern that the
disable cut, and the cut word shows only its first beats (or none). ``TP_BYTES`` gives how
many of those were data words, in stream order.

Pattern generator
-----------------

With ``TP_CTRL.PAT_EN`` 1 when ``EN`` rises, the port sends the pattern instead of the stream
(the replicator's port output stays disabled). Beat ``k`` counts from 0 over both edges;
active pins ``j < w``; both control pins are 1 during pattern cycles:

.. list-table::
   :header-rows: 1

   * - ``PAT_SEL``
     - Name
     - Pin ``j`` in beat ``k``
   * - 0
     - walking one
     - 1 when ``j == k mod w``, else 0
   * - 1
     - walking zero
     - 0 when ``j == k mod w``, else 1
   * - 2
     - AA/55
     - ``(j mod 2) xor (k mod 2)``: pins of 0xAA on even beats, of 0x55 on odd beats
   * - 3
     - FF/00
     - 1 on even beats, 0 on odd beats

Counted (``PAT_CONT`` 0): ``TP_PAT_COUNT`` cycles (2 ``TP_PAT_COUNT`` beats), then the data and
control pins are 0 and ``TP_STATUS.PAT_DONE`` sets. Continuous (``PAT_CONT`` 1): until ``EN``
falls. The pattern fields are quasi-static, so the pattern can be selected only while the port
is disabled.

Replicator
----------

``idl_repl`` forks each funnel word to three outputs: 0 the on-chip sink, 1 the memory-sink
FIFO, 2 the port FIFO. Ports as in :doc:`sink_mem` (Replicator), plus ``tp_out``
(``idl_word_if.tx``: words and the flush marker), ``tp_en_i`` (level, trace domain),
``tp_flush_req_i`` (pulse), ``filter_i[3][9]`` (quasi-static, below) and ``empty_o`` (level:
the stage holds nothing, below). The word passes through one registered stage between the
parser and the fork, so every output sees it one trace cycle after it left the funnel; this
stage and its effect on the flush completion (below) apply to all three outputs and take the
place of the combinational fork and same-cycle completion that :doc:`sink_mem` (Replicator)
describes.

**Parser.** The replicator follows the funnel byte stream from reset with the grammar of
:doc:`stream` (Funnel stream, Packets). At a chunk boundary a byte is a pad (0x00), a sync
frame byte (0xFF), an ID byte (0xF0 to 0xFE; source ``s`` = the low nibble) or a packet
header (any other value); a header is followed by its length byte and ``tsn + L`` bytes, and
the next byte is again at a chunk boundary. A pad or a sync-frame byte closes the chunk; an ID
byte opens the chunk of its source. Every byte of a word is classified in the cycle the funnel
offers the word, from the funnel's output register and the parser's state (which advances
when the word leaves the funnel), and the result is registered with the word in the stage.

**Stage.** A two-entry valid/ready stage (``idl_skid``: an output register and a skid
register, its ready a register) sits between the parser and the fork. An entry holds the
funnel word (``data``, ``nbytes``, ``eop``, ``marker``), per output the bytes to replace and
whether the word is left out, and the flush completions that follow it (below). The funnel's
``in.ready`` is the stage's registered ready. So the parser's path from the funnel's output
register ends at the stage's registers, and the outputs (valid, data) come from the stage's
registers through the fork's few gates: no path runs from the funnel through the parser into
a sink or a FIFO. The stage takes a word in every cycle in which the fork passes one on, so
the replicator still moves one word per trace cycle; while an output back-pressures it holds
two words, and the funnel waits.

**Filter.** ``REPL_FILTER_SRAM``, ``REPL_FILTER_MEM``, ``REPL_FILTER_TPORT``: bit ``s`` passes
source ``s`` (core ``i`` is ``s = i``, tap ``j`` is ``4 + j``, the system source 8) to that
output. A chunk's decision for an output is taken from the output's filter at its ID byte and
holds to the chunk's end; an ID byte of a source above 8 (never produced) passes only where
the filter is all ones; packet bytes that no ID byte precedes since reset, or after a pad or
sync frame, pass. Reset value 0x1FF (every source).

**What an output sees.** For output ``o``:

* every byte of a chunk that ``o`` drops (its ID byte and its packet bytes) is replaced with
  ``FUN_PAD`` (0x00); every other byte (kept chunks, pads, sync frames) is unchanged, at its
  position in the word;
* a word is not written to ``o`` when it holds at least one replaced byte and every byte in it
  is replaced or a pad; every other word is written.

So a decoder of ``o``'s stream, at a chunk boundary, reads pads up to the next kept ID byte or
sync frame, exactly as it skips the funnel's own padding; sync frames stay whole and word
aligned, since only whole words are removed. One relaxation of :doc:`stream`: on a filtered
output, pads may follow a sync frame before the next ID byte. With every filter at its reset
value no byte is replaced and every word is written: the outputs are those of the first
release.

**Fork and policy.** As in :doc:`sink_mem` (Fork, Discard), for three branches, on the stage's
entry in place of the funnel's word: an entry leaves the stage once each branch has taken its
word, skipped it (disabled) or dropped it. An output that drops a word still waits for its
``ready`` (the stage's ready never depends on the data), so a dropped word costs the cycle
only while that output is full. Enables: the on-chip branch is
always enabled (the sink discards by itself when not capturing); the memory branch is
``mem_en_i``; the port branch is ``tp_en_i`` = ``TP_CTRL.EN`` and the synchronized
``tp_run`` (the port runs, is not stopped and not in pattern mode). A disabled or stopped
output takes no word and never holds back the others; an enabled output that is slower than
the funnel back-pressures it, and each output gets every word exactly once, or its defined
replacement. An enable is sampled only in a cycle in which its branch holds no offered word.

**Flush merge.** Three requesters (on-chip sink, memory sink, port), one pending bit each, one
funnel flush; a request during a pending flush joins it, and the pending bits clear at the
funnel's completion (a request in that cycle starts the next flush). The completion reaches
the requesters through the stage, behind every word that left the funnel up to and including
its cycle: it rides on the word that leaves the funnel in that cycle, else it enters the stage
as an entry without a word (which every output treats as a word it leaves out); with the
stage full it waits for room, holding the funnel meanwhile, so no later word overtakes it. In
the cycle in which that entry leaves the stage, the on-chip sink's done pulses (the sink has
then taken its last flushed word, as :doc:`sink_sram` requires) and each of the memory and
port requesters gets its flush marker pending: offered from the next cycle in place of the
next word, written whether or not the branch is enabled. So the on-chip sink's done comes one
trace cycle after the funnel's while the outputs take words, later while one back-pressures.

**Empty.** ``empty_o`` is high while the stage holds no entry and no completion waits for it;
``idl_trace_dom`` reports the funnel empty to the power controller only with ``empty_o`` (the
subsystem stop's ``funnel_empty`` is the funnel's ``pwr_empty_o`` and this, :doc:`pwr`), so a stop never leaves a word or a completion
between the funnel and the sinks.

Registers (frame 10)
--------------------

Every register of the frame sits in the trace domain behind a register bridge (:doc:`regs_uarch`);
an access answers one trace cycle after ``req``. Offsets not listed answer ``PSLVERR``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields (reset value)
   * - 0x000
     - ``TP_CTRL``
     - RW
     - [0] EN (0); [1] STOP: write 1 with EN 1 requests a stop with flush, reads 1 while it is
       pending (0); [2] CTL: 0 continuous, 1 control-pin framing (0); [3] TRIG_STOP (0);
       [6:4] WIDTH, ``w = 2^WIDTH``, a value above ``log2(TP_MAX_W)`` is stored as
       ``log2(TP_MAX_W)`` (0); [8] PAT_EN (0); [10:9] PAT_SEL (0); [11] PAT_CONT (0).
       Fields [11:2] are quasi-static.
   * - 0x004
     - ``TP_STATUS``
     - RO
     - snapshot of the port domain: [0] ACTIVE: started and not stopped; [1] STOPPED;
       [2] TRIGGERED: marker sent; [3] STOP_FLUSH; [4] STOP_TRIG; [5] PAT_DONE; [6] DRAINED:
       the FIFO read side empty and the port in an idle gap sending fill (no data word,
       pattern or trigger marker in the serializer or on the pins), or disabled. Trace side: [7] TP_ON
       (the port sees EN, live); [8] STOP_PEND (as ``TP_CTRL.STOP``). Reset 0.
   * - 0x008
     - ``TP_BYTES``
     - RO
     - data bytes sent since EN rose (``W / 8`` per data word), wrapping; same snapshot as
       ``TP_STATUS[6:0]`` (0)
   * - 0x00C
     - ``TP_SYNC_PERIOD``
     - RW
     - [19:0] data bytes between alignment syncs; values below 64 are stored as 64
       (8192); quasi-static
   * - 0x010
     - ``TP_POST_COUNT``
     - RW
     - [31:0] data bytes after the trigger marker when TRIG_STOP is 1, rounded up to words
       (0); quasi-static
   * - 0x014
     - ``TP_PAT_COUNT``
     - RW
     - [31:0] cycles of a counted pattern (0); quasi-static
   * - 0x018
     - ``TP_TRIGGER``
     - WO
     - write 1 to bit 0: software trigger
   * - 0x01C
     - ``TP_CONFIG``
     - RO
     - [4:0] ``TP_MAX_W``; [15:8] ``FUNNEL_W``; [23:16] FIFO depth (16); [31:24] pattern
       length in words
   * - 0x020
     - ``REPL_FILTER_SRAM``
     - RW
     - [8:0] sources passed to the on-chip sink (0x1FF)
   * - 0x024
     - ``REPL_FILTER_MEM``
     - RW
     - [8:0] sources passed to the memory sink (0x1FF)
   * - 0x028
     - ``REPL_FILTER_TPORT``
     - RW
     - [8:0] sources passed to the port (0x1FF)

**Quasi-static configuration.** ``TP_CTRL[11:2]``, ``TP_SYNC_PERIOD``, ``TP_POST_COUNT`` and
``TP_PAT_COUNT`` are read by the port domain without a synchronizer. A write changes them only
when it finds ``EN`` 0 and ``TP_ON`` 0 (the port domain has stopped using them); otherwise
those fields keep their value and the rest of the write (EN, STOP) takes effect. The port uses
them only while its synchronized EN is 1, which rises at least two port edges after the
write that set EN (the same write may set EN and the configuration), and ``TP_ON`` falls in the
trace domain only after the port domain has seen EN low. So the port never samples them while
they change.

The filters are trace-domain registers used by the replicator in the same domain; they may be
written at any time (the decision is per chunk, at its ID byte).

Reading ``TP_STATUS`` and ``TP_BYTES``: the snapshot is refreshed continuously (one
``idl_cdc_req_ack`` transfer, about 4 trace plus 6 port cycles); a snapshot that shows
``STOPPED`` carries the final byte count. Without a running ``tp_clk`` the snapshot and
``TP_ON`` are not defined and quasi-static writes may be refused; the trace side ignores
them while EN is 0 (the replicator's port branch, the power controller's drain wait).

Power
-----

* **Root gate** of ``tp_clk`` in ``idl_pwr`` (``tp_rgclk``): closed while the subsystem is
  stopped. The trace gate request of the subsystem stop (Subsystem quiesce in :doc:`pwr`)
  crosses into ``tp_clk_i`` through an ``idl_sync_2ff`` on the ungated clock; the gate closes
  two or three ``tp_clk_i`` edges later and opens as many edges after the exit.
* **Idle gate** (``tp_gclk``): an ``idl_pwr_cg`` on ``tp_rgclk`` with ``idle`` = the port
  disabled (synchronized EN 0), not active, and the FIFO read side empty for two cycles, and
  ``wake`` = the synchronized EN (a register of ``tp_rgclk``), under ``PWR_CTRL.SRC_CG_EN``
  and ``PWR_SRC_IDLE`` like the sinks' gates. With the port at reset the port clock is gated.
* **Drain wait.** The subsystem stop decision also needs ``tport_busy`` low: ``TP_CTRL.EN`` 0,
  or the port FIFO's write count 0 and the synchronized ``tp_drained`` 1 (``DRAINED``). So a
  quiesce with the port enabled waits until the port has sent every word the stop flush
  pushed and then its idle pattern (or is denied on the time-out if ``tp_clk`` does not
  run). The port clock then stops with the pins on fill (or an idle cycle): the forwarded
  clock may keep running from the SoC's cell with ``tp_clk_en_o`` frozen high, and the
  capture device sees only fill until the port resumes with a ``TP_SYNC``.
* The port is not a funnel input, so core quiesce does not wait for it.
* The replicator's stage (Replicator) is not on the core quiesce path: a core's accept takes
  the funnel's completion of that core's flush, which does not wait for the words to pass
  the replicator (the funnel's output is taken at the same edge as without the stage while
  the outputs take words). The subsystem stop waits for the stage to be empty (one more
  trace cycle at most while the outputs take words).

Interface of idl_tport
----------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Domain
     - Function
   * - ``clk_i``, ``rst_ni``
     - trace
     - ``trace_gclk`` and the trace reset
   * - ``regs`` (``idl_reg_if.dev``)
     - trace
     - frame 10
   * - ``in`` (``idl_word_if.rx``)
     - trace
     - the replicator's port output: ``data`` and ``marker``
   * - ``trig_i``
     - trace
     - trigger pulse
   * - ``tp_en_o``, ``flush_req_o``, ``filter_o[3]``
     - trace
     - to the replicator
   * - ``busy_o``
     - trace
     - to ``idl_pwr``: drain wait
   * - ``tp_clk_i``, ``tp_gclk_i``, ``tp_rst_ni``
     - port
     - ``tp_rgclk``, ``tp_gclk`` and the port reset
   * - ``tp_idle_o``, ``tp_wake_o``
     - port root
     - to the idle gate in ``idl_pwr``
   * - ``tp_data_rise_o``, ``tp_data_fall_o``, ``tp_ctl_rise_o``, ``tp_ctl_fall_o``,
       ``tp_clk_en_o``
     - port
     - the pins (Pin mapping)

Assertions
----------

In ``dv/assert``: ``idl_repl_chk`` (bound in ``bind_msink.sv``) checks that with a filter
at its reset value the parser replaces no byte and leaves no word out, and per output that
valid and the word are held until taken, that each stage word is taken at most once and
exactly once while the branch is enabled and its filter keeps the word, that a word the
filter leaves out (or an entry without a word) is not offered, that the offered word is the
stage's word with its replaced bytes at ``FUN_PAD`` (computed in the checker), the marker
word and its order after a completed flush, that each completion reaches a requester once
per funnel completion it was pending for and exactly behind the funnel words taken up to
that completion (counted in the checker), and the flush pulses; the stage's own checker is
``idl_skid_chk``. ``idl_tport_chk`` (bound to
``idl_tport_tx`` in ``bind_tport.sv``) checks that the FIFO is read only at a slot that takes
a data word or the marker (or while discarding), that no slot falls inside a word, that a
pattern runs its words back to back, control pins equal on both beats and high only in
control-pin framing, pins at or above the active width at 0, every output 0 after the port is
disabled, ``TP_BYTES`` growing by ``W/8`` exactly with each data word, and the stopped state
held until disabled. The FIFO and the crossings have their own checkers
(:doc:`common_cells`).

Synthesis
---------

``make synth-unit UNIT=tport`` (``CONFIG=main`` and ``CONFIG=smallest``; :doc:`synthesis`,
per-unit synthesis and timing) runs the replicator and the port together under the flat top
``syn/idl_tport_flat.sv`` on ASAP7, trace clock 2500 ps, port clock 5000 ps, 30 % of the
period as delay on every port and a datapath-only bound of 2500 ps on the crossings.

* Main (``W`` 64, ``TP_MAX_W`` 16), ``make synth-unit UNIT=tport CONFIG=main`` of commit
  ``22a35cb337c1ca281055a49e0eb8d2c449ba0489`` (the replicator's stage): 13,576 cells,
  1,741.4 um2 after synthesis. Slow corner: worst setup slack +653.5 ps on the port-to-port
  path ``mem_en_i`` to ``sram_flush_done_o`` (the memory branch's enable through the fork's
  take into the stage's release and the on-chip completion; inside ``idl_dts`` it starts at
  the enable's synchronizer register); **register to register +1,526.0 ps** (from the
  parser's state register ``lenpend_q`` through the byte chain to the stage's output
  register); +864.3 ps input to register (``fun_data_i`` through the parser to the stage's
  skid register: the path that inside ``idl_dts`` starts at the funnel's output register and
  now ends at the stage); +1,222.2 ps register to output (``hold_q`` to
  ``sram_flush_done_o``). Fast corner: +794.4 ps setup, hold positive (+78.1 ps slow,
  +25.2 ps fast, ideal clock). The same after floorplan. Before the stage the worst path was
  ``fun_data_i`` through the parser to ``sram_valid_o``, +24.6 ps (12,668 cells, 1,611 um2,
  commit ``6f92bd1809a16808aacd368d897dde0bd000f8bf``).
* Smallest (``W`` 32, ``TP_MAX_W`` 4): 7,618 cells, 988 um2 at commit
  ``6f92bd1809a16808aacd368d897dde0bd000f8bf``, before the stage (worst setup slack +232.6 ps
  at the slow corner on the parser's port-to-port path); not synthesized again with the stage.
* Not run: the whole design (``make synth``) with the port connected. With the stage the
  parser's path ends at the stage's registers, so it no longer continues into the on-chip
  sink's capture logic; the stage's outputs reach the sink through the fork's gates (among
  the unit's register-to-output paths, worst +1,222.2 ps above with 30 % of the period left
  to the sink).

Verification
------------

The capture agent of the pins, the reference of the replicator's filter and the ``tport_*``
runs of ``tb_dts`` are written from this page, not from the RTL (:doc:`testplan`, Trace
port); the failures they found are in :doc:`known_issues` (Known failing tests).

**Race in the parser (fixed).** ``tport_random_m``, ``tport_random_s``, ``tport_random_b_m``,
``tport_disable_bytes_m`` and ``tport_kernel_filt_b_m`` passed in a build of ``tb_dts``
without line coverage and failed in the build with it (``--coverage``). The cause was in
``idl_repl_parse``: its per-byte decode assigned byte ``q`` of the word inside the loop over
the byte positions and, for a packet header at byte ``q``, read the length byte ``q + 1`` in
the same iteration, before the loop assigned it. That read returned what the block had left
in the byte at its previous evaluation, the byte of an earlier word: the value depended on
how the simulator ran the block. Verilator without line coverage split the block and ran
the byte assignments first, which gave the current byte; with line coverage the counters
kept the block whole and it ran in statement order, so a header took a wrong length
(``skip`` 260 instead of 14 after the word ``0x560916F0``: the length 0xFF of the sync frame
before it), the parser lost the chunk boundaries and the port's filter passed chunks it had
to drop (``tport_random_m``: the whole 1,400-byte stream where the reference keeps 472) or
dropped kept ones; an offered port word could also change while held (the FIFO's checker
fired in ``tport_random_b_m``), since the block ran again whenever another of its inputs
changed. With every filter at its reset value no byte is replaced, so only runs with a port
filter failed. The word's bytes are now a continuous assignment that the loop only reads.
Found by logging the parser's state at every funnel word in both builds of the same run
(``tport_random_s``): the funnel words were equal, the parser's state differed from
the fourth word on.

What was run
------------

* For the parser race, the ``TP_BYTES`` check after a disable and the replicator's stage:
  on the tree before them, ``python3 dv/run_tests.py --coverage --lists
  dv/tport/tests.list`` failed ``tport_random_m``, ``tport_random_s``, ``tport_random_b_m``,
  ``tport_disable_bytes_m``, ``tport_kernel_filt_b_m`` and ``tport_disable_bytes_s``; the same
  six without ``--coverage`` passed but for ``tport_disable_bytes_s``. With the three
  changes, built with line coverage: every run of ``dv/tport/tests.list`` passed
  (``tport_kernel_filt_m`` failed as listed, with the same tap-1 message), and so did
  ``pwr_latency_m`` (31 trace cycles), every ``tb_dts`` run of ``dv/msink/tests.list`` and
  the kernel and sink runs of ``dv/tb/tests.list`` (``top_kernels_*``, ``top_wrap*``,
  ``top_trig_*``, ``top_flush*``, ``top_readout_*``, ``top_stop_flush_*``,
  ``top_overflow_*``), both configurations: 84 runs; built without line coverage: every
  run of ``dv/tport/tests.list`` (``tport_kernel_filt_m`` failed as listed). ``make lint``
  (Verilator ``-Wall``, slang) and ``make elab`` on both configurations clean; ``make
  synth-unit UNIT=tport CONFIG=main`` (Synthesis above).
* ``make lint`` (Verilator ``-Wall``, slang, Verible format) and ``make elab`` on both
  configurations, first with the port tied off at the top, then connected in
  ``idl_trace_dom`` with its clock gates in ``idl_pwr``; ``make sw-check``.
* After the connection, with ``tb_dts`` running ``tp_clk_i`` free and the port disabled:
  ``top_kernels_s``, ``top_msink_both_*``, ``top_msink_flush_*``, ``top_msink_stop_*``,
  ``pwr_core_*``, ``pwr_idle_*``, ``pwr_cg_*``, ``top_discovery_*``, ``jtag_error_*``,
  ``top_random_s1_*``, ``top_trig_post_*``, ``top_flush*``, ``top_readout_*``,
  ``top_stop_flush_*``, ``top_wrap_m``, ``funnel_tput``, ``funnel_small_tput``: 34 runs, all
  passed. ``top_discovery_*`` and ``jtag_error_*`` now probe reserved frame 12 where they
  probed frame 10, which is present, and ``top_discovery_*`` checks that frame 10 answers
  ``PSLVERR`` for an offset past its registers.
* Before the connection, the existing tests of the touched areas with the checkers of this
  page bound:
  ``top_msink_*`` (26 runs), ``top_kernels_s``, ``pwr_idle_m``, ``pwr_idle_s``,
  ``pwr_core_s``, ``top_wrap_*``, ``top_flush*``, ``top_readout_*``, ``top_stop_flush_*``,
  ``funnel_tput``, ``funnel_small_tput``: all passed (``top_wrap_s`` is a listed ``xfail``
  and failed as listed), so the replicator with its filters at reset leaves the first
  release's streams unchanged.
* A smoke bench outside the suite (a random funnel stream of chunks, packets,
  sync frames and pads into ``idl_repl`` and ``idl_tport``; the pins captured and the
  continuous framing parsed from the patterns' terminators; the words compared with the
  filtered words computed in the bench from the generated chunks): both widths ``W`` 32 and
  64, pins 1 to 16, filters all, none and mixed, periods 512 to 8192, control-pin framing,
  stop with flush and stop after the post-trigger count (13 and 3 words after the marker,
  as the count gives), all four patterns counted (777 cycles, every beat checked). With the
  FIFO never empty at 16 pins and ``W`` 64 and the reset period, 99.52 % of the cycles in a
  20,000-trace-cycle window carried data words; at ``W`` 32 and 4 pins 99.52 %; in
  control-pin framing 99.96 %. This bench is not a test of the suite and its expectations
  are the reading of this page.
