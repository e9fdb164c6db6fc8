On-chip sink
============

``idl_sink_sram`` (trace domain) stores the funnel stream in a circular buffer held in one
single-port SRAM, ``FUNNEL_W`` bits wide and ``DEPTH = SINK_BYTES / (FUNNEL_W / 8)`` words deep
(4096 x 64 in the main configuration, 1024 x 32 in the smallest). Its registers are frame 3
(:doc:`registers`); the stream format is in :doc:`stream`.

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
   * - ``in`` (``idl_word_if.rx``, one link)
     - in/out
     - full words from the funnel, valid/ready; ``nbytes``, ``eop`` and ``marker`` are unused
   * - ``trig_i``
     - in
     - trigger pulse (trace domain), from the trigger unit
   * - ``regs`` (``idl_reg_if.dev``, ``AW = 12``)
     - in/out
     - frame 3, reached through a register bridge from the system domain
   * - ``flush_req_o``
     - out
     - one-cycle pulse to the funnel: flush every enabled source with SYNC
   * - ``flush_done_i``
     - in
     - one-cycle pulse from the funnel: that flush has left the funnel
   * - ``thresh_o``
     - out
     - level, registered: ``SINK_FILL >= SINK_THRESHOLD``
   * - ``idle_o``
     - out
     - the write buffer is empty and no register access, flush request or stop is open

Parameters ``W`` (32 or 64) and ``SINK_BYTES`` (a power of two, at least 1024) are checked at
elaboration.

Structure
---------

::

   in --> capture control --push--> write buffer (4 x {addr, word}) --> RAM port --> SRAM
            (wptr, wrapped, fill,                                          ^
             trigger, stop)                                                |
   regs --> idl_sink_sram_regs ---- SINK_RDATA read request ---------------+

* ``idl_sink_sram_regs``: register decode, configuration (``EN``, ``MODE``, ``POST_COUNT``,
  ``THRESHOLD``, ``RPTR``), one-cycle commands to the capture control (start, stop, software
  trigger, write-pointer load) and the ``SINK_RDATA`` read sequence.
* Capture control (in ``idl_sink_sram``): write pointer, wrapped flag, fill level, trigger
  record, post-trigger counter and stop state. All of it counts *accepted* words, so it is
  exact whatever the write buffer holds.
* ``idl_sink_sram_wbuf``: four entries of ``{word address, word}`` between capture and the
  RAM. A word accepted in cycle *t* is in the buffer from *t + 1* and written at the earliest
  in *t + 1*.
* RAM port: one access per cycle. A pending ``SINK_RDATA`` read goes first, unless a buffered
  entry targets the same word; otherwise the oldest buffered word is written.

Capture
-------

``capturing`` is ``EN`` and not stopped and (``MODE`` is not 2 or the trigger has come) and the
post-trigger count is not exhausted. While capturing, each word accepted on ``in`` is stored at
the write pointer, which then advances by one and wraps from ``DEPTH - 1`` to 0; the store that
writes word ``DEPTH - 1`` sets the wrapped flag. ``in.ready`` is low only while capturing with
a full write buffer. A sink that is disabled, stopped, or waiting for its trigger keeps
``in.ready`` high and discards. Every term of ``in.ready`` is a register, so there is no
combinational path from ``in.valid`` to ``in.ready``.

Writing ``EN`` from 0 to 1 starts a capture: it clears the fill level, the wrapped flag, the
trigger record and the stopped state. The write pointer is kept, so software chooses the start
position through ``SINK_WPTR`` while ``EN`` is 0 (the write clears the wrapped flag). A write
to ``SINK_WPTR`` while ``EN`` is 1 is ignored and answers without error. ``SINK_FILL`` counts
stored words since ``EN`` rose and saturates at ``DEPTH``; the oldest valid word is at
``SINK_WPTR - SINK_FILL`` (modulo ``DEPTH``).

Modes (``SINK_CTRL.MODE``):

* 0, circular: stores until ``EN`` falls or ``STOP``; a trigger is recorded but does not stop.
* 1, stop after count: after the trigger, stores ``SINK_POST_COUNT`` more words, then stops.
  With a count of 0 nothing is stored after the trigger cycle.
* 2, start on trigger: discards until the trigger, then as mode 1.
* 3 is reserved and behaves as mode 0.

``MODE`` and ``SINK_POST_COUNT`` are meant to be written while ``EN`` is 0; ``MODE`` takes
effect at once, ``SINK_POST_COUNT`` is loaded into the counter at the trigger.

Trigger position
----------------

The first trigger (``trig_i`` or a write of 1 to ``SINK_TRIGGER``) while ``EN`` is 1 and the
sink is not stopped is recorded; later ones are ignored until the next start. The record is the
state *after* the trigger cycle's store: ``SINK_TRIG_PTR`` is the index of the first word
written after the trigger cycle and its bit 31 is the wrapped flag after that cycle. The word
stored in the trigger cycle itself precedes the trigger and is not counted in
``SINK_POST_COUNT``.

On the wrap cycle (the trigger arrives in the cycle that stores word ``DEPTH - 1``) the record
is ``SINK_TRIG_PTR = 0`` with bit 31 set, and ``SINK_STATUS[5]`` (trigger on the wrap cycle) is
set. At full input rate, a trigger one cycle earlier records ``DEPTH - 1`` with the flag clear
(on the first pass); one cycle later, 1 with the flag set. In mode 2 the trigger cycle's word
is discarded, so the record is the write pointer at the trigger.

Stop
----

Writing ``SINK_CTRL`` with ``EN`` 1 and ``STOP`` 1 while not stopped sends ``flush_req_o`` (one
pulse; a second ``STOP`` while one is pending is ignored). Capture continues until
``flush_done_i``; the word accepted in that cycle is still stored, then the sink stops
(``SINK_STATUS[3]``). The funnel must therefore pulse ``flush_done_i`` no earlier than the
cycle in which its last flushed word is accepted on ``in``. Writing ``EN`` 0 cancels a pending
stop. The funnel flushes every input that is enabled in ``FUN_SRC_EN``; an enabled input whose
source does not answer keeps the stop pending.

Register readout
----------------

``SINK_RDATA`` reads the SRAM word at ``SINK_RPTR``: with ``FUNNEL_W`` 64 the first read
returns bits [31:0] and the second bits [63:32], and the second read advances ``SINK_RPTR``
(with wrap); with ``FUNNEL_W`` 32 every read advances it. Writing ``SINK_RPTR`` restarts at the
low half. The register ack waits for the RAM: the read request is raised the cycle after
``regs.req``, the RAM is read in the cycle it is granted, and ``regs.ack`` follows two cycles
later with the word. After each ack the frame ignores ``req`` for one cycle, so a side effect
(the pointer advance) happens once per access.

Ordering: a read whose word is still in the write buffer waits until that entry is written
(at most four cycles; the buffered writes proceed meanwhile), so a read never returns a word
older than one already accepted.

Backpressure bound. A read takes one RAM cycle from the writes. The write buffer has three
spare entries at full input rate, so the first reads that are not compensated by idle input
cycles cost nothing; after that each ``SINK_RDATA`` read lowers ``in.ready`` for at most one
trace cycle. Successive accesses to the frame start at least five trace cycles apart (request,
RAM, data, ack, hold) and a bridged access takes several more, so readout during capture at
full input rate costs at most one cycle in five, and none while the funnel leaves at least one
idle cycle per read.

Reset values
------------

``EN`` 0, ``MODE`` 0, ``SINK_POST_COUNT`` 0, ``SINK_THRESHOLD`` ``DEPTH`` (so ``thresh_o`` is
low until the buffer is full), ``SINK_RPTR`` 0, write pointer 0; status all clear.

Checker
-------

``dv/assert/idl_sink_sram_chk.sv``, bound by ``dv/assert/bind_sink.sv``: the funnel holds
``in.valid`` and the word until taken; ``in.ready`` high whenever not capturing and low only
with a full buffer; no store while stopped; no push into a full or pop from an empty write
buffer; RAM read and write never in the same cycle; a RAM read only when requested, the request
held until granted and granted after at most four cycles of waiting; the write pointer advances
by exactly one per store and holds otherwise; fill at most ``DEPTH``; ``regs.ack`` a one-cycle
pulse within ``req``; ``flush_req_o`` a one-cycle pulse, never while a stop is pending; the
registered zero flag of the post-trigger counter equals the counter being zero (the flag is
computed from registers in parallel with the decrement, so the 32-bit decrement does not feed
the compare).

Synthesis
---------

``make synth-unit`` (``UNIT=sink_sram``; :doc:`synthesis`, per-unit synthesis and timing) ran the
unit on ASAP7 at the trace clock (2500 ps). No macro of the platform holds the whole array, so
for that run the SRAM wrapper is built from 256-word fakeram macros (16 at 4096 x 64, four at
1024 x 32) by a synthesis-only body of ``idl_sram_sp`` kept with the flow configuration; the
behavioural body in ``rtl/common`` is what simulation uses. Both configurations meet before
placement at both corners (main: worst slack +1316 ps, register read address to the macros'
address pins +1440 ps). The macros' timing is the fakeram Liberty's, not a real memory's.
