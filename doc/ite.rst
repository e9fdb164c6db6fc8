Instruction trace encoder
=========================

``idl_ite`` is the instruction trace encoder of one core. It runs in the core's clock domain
(450 MHz, 2.22 ns), observes ``RETIRE_WIDTH`` retirement slots per cycle without ever
stalling the core, and hands ``PKT_SYNC``, ``PKT_INST`` and ``PKT_OVERFLOW`` messages to the
core's packetizer. Every byte it emits is defined in :doc:`stream` (sections Retirement
ingress, Instruction records, Instruction messages); its registers are frame 16 + i of
:doc:`registers`. This page describes how the RTL implements that specification.
The trace filters of release 2 (:doc:`filter`) are built as that page specifies: a compare
stage (``idl_ite_fcmp``) between the ingress register and stage 1, the trace state in
stage 1, and the registers at 0x020 to 0x07C. This page describes the encoder with them; the
filter's rules (conditions, off and on points, records) are in :doc:`filter` only.

.. contents::
   :local:

Files
-----

.. list-table::
   :header-rows: 1

   * - File
     - Content
   * - ``rtl/ite/idl_ite.sv``
     - unit top: interfaces, clock gate and its control, ``idle_o``
   * - ``rtl/ite/idl_ite_pkg.sv``
     - record formats between the stages (buffer entry, record, encoded record); repeat
       history depth and the ``SEQ_REPEAT`` encoding
   * - ``rtl/ite/idl_ite_fcmp.sv``
     - ingress register (slots and ``EN``), the filter compares, the condition register, the
       one-cycle delay of the flush requests
   * - ``rtl/ite/idl_ite_filter.sv``
     - stage 1: trace state (on, start/stop state), off and on points, pairing, privilege
       changes, SYNC points, overflow, flush requests (also the one of a disable)
   * - ``rtl/ite/idl_ite_seqx.sv``
     - the trigger sequencer's state into the core domain (system-side register, one
       ``idl_cdc_req_ack``, core-side ``seq_q``); instantiated in ``idl_core_dom``
   * - ``rtl/ite/idl_ite_recbuf.sv``
     - record buffer: ``RETIRE_WIDTH + 1`` writes and one read per cycle
   * - ``rtl/ite/idl_addr_comp.sv``
     - stages 2 and 3: dictionary compare, resolve, FIFO replacement, slicing, record bytes
   * - ``rtl/ite/idl_ite_enc.sv``
     - stage 4: repeat folding (REPEAT and SEQ_REPEAT), message aggregation, SYNC /
       OVERFLOW / flush messages
   * - ``rtl/ite/idl_ite_regs.sv``
     - register slice; detects a write that clears ``EN`` and requests its flush
   * - ``dv/assert/idl_ite_chk.sv``, ``idl_ite_filter_chk.sv``, ``idl_ite_recbuf_chk.sv``,
       ``idl_addr_comp_chk.sv``, ``idl_ite_enc_chk.sv``, ``bind_ite.sv``,
       ``idl_ite_seqx_chk.sv``, ``bind_ite_seqx.sv``
     - bound checkers

Pipeline
--------

::

  retire slots --> [ingress reg] --filter compare--> [condition reg] --stage 1-->
      (clk_i, ungated)
  --> record buffer --> [S2 reg] --compare--> [S3 reg + hit vector]
      (gated clock from here on)
  --resolve/slice/pack--> [S4 reg] --aggregate--> [message reg] --> msg

Compare stage (``idl_ite_fcmp``, ungated ``clk_i``)
  The ingress register takes every slot every cycle while the effective ``EN`` is set, and
  registers ``EN`` with them; it is on the ungated clock, so the first retirement after
  an idle period is never lost. Each slot of the ingress register is compared in parallel
  with the filter (:doc:`filter`, Instruction encoder: pipeline): eight 64-bit magnitude
  compares for the four ranges, the ``START`` and ``STOP`` equalities (retired
  instructions only), the privilege mask bit of its level and the sequencer mask bit of
  ``seq_q``; the condition, the first failing reason (privilege, range, sequencer) and the
  two hits are registered with the slot into the condition register, with ``EN`` and the
  slots' timestamp. The flush requests (interface pulse, ``ITE_FLUSH`` write, disable) pass
  one flop alongside, so stage 1 takes them behind the same slots as before the stage was
  added. A second timestamp register, loaded every cycle, holds the timestamp of the cycle
  the ingress register sampled: stage 1 stamps its flush entries with it (the timestamp the
  flush entry had before the stage was added). Nothing in this stage depends on stage 1
  except the ingress enable and the condition register's timestamp enable (Overflow).

Stage 1: filter (``idl_ite_filter``, ungated ``clk_i``)
  Stage 1 works on the condition register and its registered ``EN``, so every slot sampled
  while ``EN`` was set is traced (subject to the filter), also the last cycle before ``EN``
  falls. It walks the registered slots in order (slot 0 first) with this state: the trace
  state ``on`` and the start/stop state ``ss`` (:doc:`filter`, Which slots are traced), a
  flag that a retired instruction was seen since the enable (for the ``PRIV`` of an on
  point), the
  pending event (a discontinuity or trap waiting for its target: its address, trap flag,
  cause and interrupt flag), the privilege and pc of the last retired instruction, the
  event count since the last SYNC, a restart flag (a SYNC_START is due after enable,
  OVERFLOW or SYNC_END), a flag that a SYNC_START was written since the last enable,
  OVERFLOW or SYNC_END, the overflow state with its dropped-event count, and waiting flush
  requests. A restart (the first cycle of slots after ``EN`` rises, the cycle in which the
  OVERFLOW marker is written) discards the pending event and sets the restart flag before
  the cycle's slots. While ``EN`` is 0 no slot arrives and this state waits for the enable
  edge; the pending event is kept until then, so that the flush of a disable still finds a
  pending trap when it had to wait for room (see Enable). At an enable ``on`` is 0 and ``ss``
  is ``!START_EN``. For each valid slot:

  * whether it is traced: a retired instruction when its condition holds and ``ss`` (set
    first by its own start hit) is 1, a trap slot when ``on`` is 1 and its condition holds;
    an untraced slot while ``on`` is 1 is a failing slot, a traced retired instruction with
    its stop hit a stop point (both off points), a traced retired instruction while ``on``
    is 0 an on point;
  * if an event is pending and the slot is traced, the slot completes it (target = the
    slot's pc, or its epc for a trap slot), unless the restart flag is set: an event
    completed at or before the restarting SYNC_START is discarded;
  * a traced retired instruction (not a trap slot) whose privilege differs from the last
    retired instruction's is a privilege change, again not while the restart flag is set;
  * a traced retired instruction is a SYNC_START point when the restart flag is set, or
    when the event count including this slot's event and privilege change reaches
    ``ITE_SYNC_PERIOD`` (not 0); at a trap slot that reaches the period the count is held
    at the period, so the next retired instruction carries the SYNC_START;
  * an on point whose privilege differs from the last retired instruction's since the
    enable adds the ``PRIV`` that follows its SYNC_START;
  * at an off point, when a SYNC_START was written since the restart, the entry carries
    ``TRACE_OFF`` with the reason (``OFF_STOP`` at a stop point, else the compare stage's)
    and a ``SYNC_END`` (a failing slot's with the last retired pc and privilege, which are
    the last traced ones while ``on`` is 1, and ahead of them the pending trap as ``TRAP``
    with unknown handler); every off point sets the restart flag;
  * a taken branch, jump, indirect jump, trap return or trap slot becomes the new pending
    event, whether traced or not; the privilege and pc of every retired instruction are
    tracked; ``on`` takes the slot's traced value (0 after a stop point), ``ss`` falls after
    a retired instruction with its stop hit.

  A slot with any of these records writes one buffer entry, which keeps the slot's records
  in stream order: event, PRIV, SYNC_START, the on point's PRIV, TRACE_OFF, SYNC_END. With
  every filter register at reset every slot is traced, no off point occurs and the entries
  are those of the encoder without the filter. At ``RETIRE_WIDTH`` 2, two entries per cycle
  complete two events (slot 0 completes the event pending from an earlier cycle and slot 1
  completes slot 0's discontinuity). With the OVERFLOW marker ahead of the slots, or a flush
  entry behind them, a cycle writes at most ``RETIRE_WIDTH + 1`` entries (the marker and a
  flush entry never share a cycle: a flush waiting at the marker ends with it, see Flush).

Record buffer (``idl_ite_recbuf``)
  A circular buffer of flops, ``DEPTH = 8 * RETIRE_WIDTH`` entries (16 at main, 8 at
  smallest) of 201 bits: flags, cause, privilege, the off reason, two 64-bit addresses and
  the 48-bit timestamp of the retirement cycle. Up to ``NW = RETIRE_WIDTH + 1`` entries are
  written at consecutive positions from the write pointer; the read side offers the head
  entry's records one per cycle (event, PRIV, SYNC_START, the on point's PRIV, TRACE_OFF,
  the off point's SYNC_END, as present: a seven-input priority encoder over the entry's
  record flags less those already taken; for a flush entry, the trap with unknown handler if
  it carries one, then the flush record) and pops the entry with its
  last record. No RAM macro: the buffer needs ``NW`` write ports.

Stage 2: dictionary compare (``idl_addr_comp``)
  The stage-2 register holds the record taken from the buffer. For a discontinuity, its
  ``{branch, target}`` pair is compared in parallel with all ``DICT_ENTRIES`` entries (valid
  bit and 128-bit equality each) and, separately, with the pair held in stage 3. The result
  is corrected for what stage 3 does at the same clock edge: when stage 3 writes a miss at
  write index ``w``, bit ``w`` of the hit vector is replaced by the stage-3 comparison
  (forwarding: the pair just inserted, including the second discontinuity of the same
  cycle, hits at ``w``; an old entry at ``w`` that is being evicted no longer hits); when
  stage 3 executes a SYNC the hit vector is cleared. The corrected one-hot vector is
  registered with the record into stage 3. Records move between stages only when the next
  stage is free or moving, and the dictionary changes only when a record leaves stage 3, so
  a stalled record keeps a vector that matches the dictionary it will see.

Stage 3: resolve, replace, slice, pack (``idl_addr_comp``)
  The OR of the hit vector decides hit or miss; the index is the OR of the set positions.
  A hit becomes ``HIT`` and changes nothing. A miss writes the pair at the write index, sets
  its valid bit and advances the index (modulo ``DICT_ENTRIES``). Slicing compares each
  16-bit slice; the number of slices is the highest differing slice plus one. A miss
  slices the branch against ``R`` and the target against the branch, a trap the epc
  against ``R`` and the handler against the epc; ``R`` then takes the target or handler. A
  SYNC_START (and a SYNC_END) clears every valid bit, zeroes the write index and loads
  ``R`` with its pc. A trap with unknown handler (from a flush entry) is packed with
  ``nh = 7`` and no handler slices and leaves ``R`` at its epc. The stage packs the record
  bytes (up to 19), or the SYNC (9 bytes) and OVERFLOW (2 bytes) payloads, into the stage-4
  register.

Stage 4: messages (``idl_ite_enc``)
  Holds the open ``PKT_INST`` message (32-byte payload, byte count, timestamp of its first
  record), the repeat history, the open run, an idle counter and the message register that
  drives ``msg``. The message register is loaded only while empty, so ``msg.ready`` drives
  no pipeline enable; a message accepted in one cycle lets the next one load in the
  following cycle.

  Repeat folding (:doc:`stream`, Repeat folding) keeps two small structures in flops:

  * the **history**: four entries of the 6-bit ``HIT`` index, each with a valid bit; entry 0
    is ``H[1]``. A ``HIT`` taken into the open message shifts in at entry 0, whether it is
    written, joins the run or opens one; the valid bits therefore fill from entry 0, and
    "the history holds at least ``Q`` records" is valid bit ``Q - 1``. A ``MISS``, ``TRAP``
    or ``PRIV`` record and every close of the message clear the valid bits; a ``HIT`` that
    opens a message sets entry 0 alone. The indices are datapath registers with an enable,
    the valid bits are reset.
  * the **run**: period minus one (2 bits) and count (14 bits, 0 when no run is open). The
    last record of a run is always ``H[1]``, so a run of period 2 to 4 and count 1 is written
    from entry 0 as a ``HIT``.

  In every cycle the record in the stage-4 register is compared with the four entries at
  once (four 6-bit equalities gated by the valid bits and the record's ``HIT`` flag). The
  open run's period selects one of the four results (the record joins the run), and a
  four-input priority encoder gives the smallest matching period for a new run. Nothing is
  searched: the history is four entries wide and all of them are compared in the same
  cycle. Everything else the decision needs comes from registers and is computed beside the
  compares: the written form of the open run (0 to 2 bytes, from its period, count and
  entry 0), the count plus one with its written length and the limit compare (8192 for
  period 1, 1024 otherwise), and the two sums ``used + grown run <= 32`` and
  ``used + written run + record length <= 32``. The compares only steer the final selects:

  * a ``HIT`` that joins the run while the grown run fits adds one to the count; at the
    count limit the run is written at once (two bytes) and closes;
  * with no message open, the record opens one (a ``HIT`` sets history entry 0);
  * when the written run and the record fit, the run is appended, then the record; a ``HIT``
    that opens a run ``{Q, 1}`` appends nothing (it was counted as one byte, which that run
    takes when it is written), and the run register takes ``{Q - 1, 1}``;
  * otherwise, with the message register free, the message closes with its run written and
    the record opens the next message; this is also the path of a ``HIT`` that joins the
    run but whose grown run does not fit.
  * A SYNC_START or OVERFLOW record first closes an open message (one cycle), then loads its
    own message. An OVERFLOW record that ends a flush is loaded with ``msg.flush`` set.
  * After ``ITE_IDLE_CLOSE`` cycles in which no record arrives, an open message closes.

  Closing a message appends the written run to the payload and clears the run and the
  history, in the same cycle in which the message register is loaded.

Latency and throughput
----------------------

Counted from the RTL structure (register stages), not measured: a slot sampled into the
ingress register at edge 0 is in the condition register at edge 1, in the buffer at edge 2,
in stage 2 at edge 3, in stage 3 at edge 4, in the stage-4 register at edge 5; a SYNC or
OVERFLOW message is offered on ``msg`` after edge 6; an INST record is in the open message
after edge 6 and leaves with it. A flush request pulse sampled at edge 0 (on ``flush.req``,
or the registered request of an ``ITE_FLUSH`` write or of a disable) is in the delay flop
at edge 0 and writes its entry at edge 1 when the buffer has room, and follows the same path
from there. A write that clears ``EN``, accepted at edge 0 (the slots sampled there are the
last ones traced), requests its flush in the cycle after edge 0, which reaches stage 1 in
the cycle after edge 1 with those slots, and writes the entry at edge 2, behind their
entries. The compare stage adds one cycle to every record, flush and completion
(``flush.done``, ``ITE_FLUSH[0]`` falling); with the filter registers at reset the entries,
their order and their timestamps are those of the encoder without the stage. The overflow
and flush handling below does not change the stages or their latency.

The compare stage and stage 1 take ``RETIRE_WIDTH`` slots every cycle. The compressor (stages 2 and 3) moves one
record per cycle; stage 4 takes one record per cycle except in a cycle where it closes a
message and the message register is still full, and except for the extra cycle that a
SYNC or OVERFLOW takes to close the open message; repeat folding adds no cycle (a record
that joins or opens a run is taken in the cycle it is offered). A record stream with more than one
record per cycle on average (more than half of the instructions being discontinuities at
``RETIRE_WIDTH`` 2), or a packetizer that accepts messages slower than they close, fills
the buffer and leads to overflow.

Record buffer depth
-------------------

``DEPTH = 8 * RETIRE_WIDTH``. The buffer must hold ``NW`` free entries before the OVERFLOW
marker can be written (the exit rule below), so ``DEPTH > NW``. Beyond that it absorbs the
two sources of short-term excess: runs of two-event cycles at ``RETIRE_WIDTH`` 2 (the
compressor drains one record per cycle, so a run of ``k`` such cycles leaves ``k`` entries
behind; 16 entries absorb 16 consecutive cycles of 32 instructions that are all
discontinuities), and stage-4 stalls while the message register waits for the packetizer
(a 40-byte packet is 5 words at 64-bit funnel width and 10 at 32-bit; at one record per
cycle the buffer covers 8 cycles of waiting per retirement slot). A deeper buffer would not
change the sustained rate, which the packetizer and funnel set; it costs 196 flops per
entry.

Overflow
--------

Stage 1 checks the buffer's registered free-space flags every cycle. A cycle's slot entries
are written together when they all fit; otherwise the cycle opens an overflow and all its
entries are dropped (:doc:`stream`, Overflow). Every cycle after that drops its entries
until the overflow closes. The events of the dropped entries (completed discontinuities and
traps, and privilege changes; not SYNC points) are counted in 16 bits, saturating. Pairing,
privilege tracking and the periodic event count continue while dropping, and a SYNC point
met while dropping is dropped with its entry (it is not counted); the ``PRIV`` after an on
point's ``SYNC_START`` (:doc:`filter`, On points) is not counted, like the SYNC point. The
overflow closes in the first cycle with at least ``NW`` free entries: the OVERFLOW marker
(with the count) is written ahead of that cycle's slots, and the restart discards the event
pending at that moment (not counted) and gives the next retired instruction a SYNC_START. Events
completed after the marker and at or before that SYNC_START (by trap slots before the first
retired instruction, and by that instruction itself) are discarded by the restart rule and not
counted either: the buffer had room for them, so they were not dropped.

The marker takes the timestamp of the cycle held in the ingress register when it is written:
the retirement cycle of the slots it is written ahead of (one cycle before the write), not
the timestamp of the write cycle. The restarting SYNC_START is one of those slots or a later
one, so its timestamp is never below the OVERFLOW message's; with the write cycle's timestamp
the OVERFLOW message was one cycle later than the SYNC_START behind it whenever that
SYNC_START was in the exit cycle's slots (the instruction source's packet timestamps then
decreased). Every entry written before the marker was written in an earlier cycle, so it
carries at most that timestamp too. The ingress register's timestamp is loaded with valid
slots and in every cycle in which an overflow is open or valid slots are in the register
(an overflow may open at them), so it is current whenever a marker can be written.
``ITE_STATUS[2]``
sets when an overflow opens, ``ITE_DROP_COUNT`` adds every dropped event (one cycle after
the cycle that dropped it, see Timing), ``ITE_OVF_COUNT`` counts OVERFLOW markers. The core is never stalled; ``msg.ready`` low only fills the
pipeline and then the buffer.

Flush
-----

A pulse on ``flush.req`` (with ``flush.sync``), a write of ``ITE_FLUSH[0]`` (with
``ITE_FLUSH[1]``) or a write that clears ``ITE_CTRL.EN`` (always with SYNC, see Enable) is
held in stage 1 until a flush entry can be written, behind the entries of the slots of that
cycle (it needs one free entry beyond them; slots of later cycles may be written before it
while it waits); requests from all sources that wait together share one entry. The entry
carries the last retired pc and privilege. It asks for a SYNC_END only when requested and a
SYNC_START was written since the encoder was last enabled and since the last OVERFLOW or
SYNC_END (a SYNC_END without a SYNC_START before it carries nothing a decoder can use);
disabling the encoder does not cancel it. With a SYNC_END, a pending discontinuity is
discarded (the SYNC_END covers its branch) and a pending trap rides on the flush entry and
is emitted first as a ``TRAP`` record with ``nh = 7`` (handler unknown; its timestamp is
that of the flush entry's cycle); stage 1 then sets the restart flag, and stage 3 clears the
dictionary and loads ``R``. Stage 4 closes the open message with its pending REPEAT, then
emits the SYNC_END message; the last message of the flush has ``msg.flush`` set (the closed
INST message when no SYNC_END is asked for, or a marker-only message, ``PKT_INST`` with
``nbytes`` 0, when nothing was open).

A flush request that waits while an overflow is open, or that arrives in the cycle in which
the OVERFLOW marker is written, is ended by the marker: the OVERFLOW message is the last
message of the flush and has ``msg.flush`` set, and no SYNC_END is emitted (no SYNC_START
has been written since that OVERFLOW). So a flush that arrives while events are dropped
completes after the OVERFLOW message, with the trace up to the overflow.

``flush.done`` pulses in the cycle after the last message of the flush was accepted, for
flushes requested on the interface. The flush of a disable is a register flush.
``ITE_FLUSH[0]`` reads 1 while a register flush is requested or waits in stage 1 or any
register flush entry is in the pipeline (a counter of entries written minus completions), so
after overlapping requests it reads 0 only when the last of them has completed; a request
while an earlier one still waits in stage 1 joins it (one entry, with SYNC when either asks
for it). A flush works with the encoder disabled; after the flush of the disable it has no
SYNC_START to close and emits the marker only.

Enable
------

While ``ITE_CTRL.EN`` is 0 the ingress register takes no slots; the first cycle of slots
after ``EN`` rises restarts (pending event discarded, restart flag set), so the first
retired instruction gets a SYNC_START. Slots sampled in the last cycle with ``EN`` set (the
cycle in which the register write is accepted) are still filtered in the next cycle, since
stage 1 uses ``EN`` as registered with them; instructions retired after the write are not
traced. Records already in the pipeline drain normally after ``EN`` falls.

A write that clears ``EN`` while it is set also requests a flush with SYNC, exactly as an
``ITE_FLUSH`` write with [1] set; a write that sets ``EN``, or writes 0 while ``EN`` is
already 0, requests nothing. ``idl_ite_regs`` registers the request, so it reaches stage 1
in the cycle in which stage 1 filters the last slots sampled with ``EN`` set, and the flush
entry is written behind their entries. The stream therefore ends with a SYNC_END carrying
the last instruction retired while ``EN`` was set, when a SYNC_START was written since the
last enable, OVERFLOW or SYNC_END; a pending trap goes out first as ``TRAP`` with
``nh = 7``, a pending discontinuity is discarded and the open message closes (Flush). A
disable while events are dropped ends at the OVERFLOW message, with no SYNC_END.

The flush entry waits only while the buffer has no free entry beyond that cycle's slots or
an overflow is open. While it waits, stage 1 keeps the pending event (no slot arrives) and
no slot enters the condition register even if ``EN`` is set again meanwhile (the compare
stage drops them, with their registered ``EN``): slots of the new enable would otherwise be
written ahead of the SYNC_END that ends the previous one. Stage 1's wait flag is a flop that
gates the condition register's load; since stage 1 runs one cycle behind the ingress
register, this blocks the same retirement cycles as a block of the ingress register did
before the compare stage. A re-enable written while the flush waits takes effect for the
slots retired in the cycle in which stage 1 writes the entry and later, one cycle after the
entry is written as seen from the buffer (``ITE_CTRL.EN`` and ``ITE_STATUS[0]`` read 1 from the write on); instructions
retired before that are not traced, and the first one after it gets the restarting
SYNC_START. A further disable while the flush waits joins it.

Clock gating
------------

The record buffer and stages 2 to 4 run on ``gclk`` from one ``idl_clk_gate``. Stage 1,
the clock-gate control and the register slice stay on ``clk_i``. The enable is
``!rst_ni || cg_force_i || !ITE_CLKGATE[31] || !quiet || (EN && idle_count < ITE_CLKGATE[15:0])``
(``cg_force_i`` is the power controller's policy input, high while ``PWR_CTRL.SRC_CG_EN`` is
clear, :doc:`pwr`), where
``quiet`` means no entry in the buffer, no record in stages 2 to 4, no open or offered
message, no flush completion pulse pending, no valid slot in the ingress register, no
waiting flush request or open overflow, and no flush request arriving in this cycle (an
interface pulse, or the registered request of an ``ITE_FLUSH`` write or of a disable). The idle
counter counts consecutive quiet cycles. The gate therefore opens in the cycle in which the
first new entry is written (the ingress register is a flop, so the enable meets the gate's
setup), closes at once when the encoder is disabled and quiet, and after ``ITE_CLKGATE``
quiet cycles when enabled. After a disable it stays open until the flush of the disable is
done (the cycle of its completion pulse) and closes in the next cycle; the requests of an
``ITE_FLUSH`` write and of a disable are registered in the register slice (they reach stage 1
in the cycle after the write), so they drive the enable from a flop and the register address
decode never reaches the gate's enable latch. Reset forces the gate open,
since the gated registers reset synchronously. ``ITE_STATUS[1]`` reads the gate's state;
``idle_o`` is ``quiet``. A discontinuity pending in stage 1 does not keep the clock on: it
lives in ungated flops.

Registers
---------

``idl_ite_regs`` answers one cycle after ``req`` rises, with ``err`` for offsets above
0x07C and for a write to a quasi-static filter register (``ITE_SS_CTRL``, ``ITE_START``,
``ITE_STOP``, the range bounds) while ``ITE_CTRL.EN`` reads 1; a failed access changes
nothing. Writes honour the byte strobes. It holds ``EN``, ``SYNC_PERIOD`` (reset 1024),
``IDLE_CLOSE`` (reset 64), ``CLKGATE`` (reset 16, enable 1), the overflow flag (W1C), the
count of register flushes in the pipeline behind ``ITE_FLUSH[0]`` (see Flush), the
registered flush request of an ``ITE_FLUSH`` write with its SYNC flag, the registered flush
request of a write that clears ``EN`` (``EN`` was 1 before the write, byte 0 written with
bit 0 clear), the two 32-bit saturating counters, and the filter registers of
:doc:`registers` (frame 16 + i, 0x020 to 0x07C): ``ITE_FILT_CTRL`` (live, read by the
compare stage directly, reset 0xF7), ``ITE_SS_CTRL``, ``ITE_START``, ``ITE_STOP`` and the
four ranges' 64-bit bounds (quasi-static, reset 0), ``ITE_FILT_STATUS`` (``ON`` and ``SS``
from stage 1, ``SEQ`` = ``seq_q``, ``REASON`` of the last ``TRACE_OFF`` written) and
``ITE_OFF_COUNT`` (``TRACE_OFF`` records written into the buffer, 32-bit saturating; it
adds a cycle's records one edge later, as ``ITE_DROP_COUNT`` does). Writes to read-only
registers are ignored without error. ``ITE_FLUSH[0]`` also reads 1 in the cycle in which a
register flush request is in the compare stage's delay flop.

Timing
------

The bullets below are logic-depth estimates, with the tool notes' figure of about 1.1 ns for
a 32-bit add at the slow corner as the scale; the synthesized figures are under What was run
and in :doc:`synthesis`. Inside the whole design a path comes out slower than in the unit's
own run, since the mapper sizes the whole netlist at once (:doc:`synthesis`, Instruction
encoder in the whole design): stage 1 is therefore kept well inside the period in the unit.

* Compare stage: per slot eight 64-bit magnitude compares and two 64-bit equalities from
  the ingress register and the filter registers, then the range combination, the mask
  selects and the reason priority, into the condition register; no stage-1 signal enters
  it. About 1.6 ns estimated (:doc:`filter`, Instruction encoder: pipeline).
* Stage 1 (longest): condition register, itype decode, the slot chain (with the trace
  state, start/stop state and started flag as three more one-bit chain signals, each a
  two-level function of the registered condition and hits), the space check, the
  placement of the entries and the buffer's write enables. No arithmetic wider than three
  bits is in the chain: every sum of the periodic-SYNC count that a cycle can reach
  (``evcnt + 0`` to ``evcnt + 2 * RETIRE_WIDTH``) and its compare with ``ITE_SYNC_PERIOD``,
  and the compare of the period with 0 to ``2 * RETIRE_WIDTH`` for a count restarted at a
  slot of the cycle, are formed from registers beside the chain; the chain carries the count
  as a base (the register, 0, or the period once reached) and a number of events added, and
  selects. The buffer's free space arrives as registered flags (``k`` or more entries free,
  ``k`` = 1 to ``NW``) that the record buffer selects by the cycle's write number and pop
  among compares of its registered count; stage 1 takes the flag of the cycle's need (one
  multiplexer) for the fit, the flush entry and the overflow exit. A cycle writes all its
  slot entries or none, so the entries' positions follow from the slots' needs and the
  overflow state alone, and the flags decide only the number of entries written, which
  gates the buffer's write enables (their position decode comes from the write pointer
  register). The OVERFLOW count is selected among its saturated sums ``count + j`` by the
  drop number, so the marker's count is exact. ``ITE_DROP_COUNT`` registers the drop number
  before its 32-bit saturating add: the register shows a dropped event one cycle after the
  cycle that dropped it (``ITE_OVF_COUNT`` and ``ITE_STATUS[2]`` are not delayed, and no
  message changes).
* Stage 2: 64-bit XOR and a 129-input AND per entry (about eight gate levels), the
  correction mask (stage-3 hit OR of 16 bits, a decode), into the stage-3 hit vector. About
  0.7 ns; the fan-in of the stage-2 register into 16 comparators (``2 x 64`` loads per bit)
  needs buffering.
* Stage 3: 16-bit slice compares, a 4-to-3 priority, the target placement multiplexer
  (five positions) and the record-byte OR. About 0.8 ns. ``R`` loops through a three-input
  multiplexer only (hold, target or handler, epc of a trap with unknown handler).
* Stage 4: the history compares (four 6-bit equalities in parallel, about three gate
  levels) and the four-to-one select of the run's period decide join, new run and take;
  the 7-bit sums, the fit compares, the run's written bytes (a 13-bit decrement of the
  count) and the growth and limit checks come from registers and run beside the compares.
  The five-level byte shifter (0 to 31 bytes) of the run and record bytes into the 32-byte
  payload sees the compares only through the mask that drops a ``HIT`` opening a run, one
  gate level before the shifter, then the final multiplexer. About 1.3 ns estimated; see
  What was run for the synthesized figure.
* Flow control: stage 4's take decision feeds the stage-3 and stage-2 move signals, the
  buffer pop, and about 600 register enables; ``msg.ready`` is kept out of this path.
* Clock gate enable: the buffer count, busy flags and a 16-bit compare of the idle
  counter, against the gate's setup to the rising edge.

Checkers
--------

Bound by ``dv/assert/bind_ite.sv``: message valid held and fields stable until ready, at
most 32 payload bytes, empty messages only as flush markers, ``flush.done`` only with an
interface flush outstanding and for one cycle, register ack only with a request
(``idl_ite_chk``); at most ``NW`` entries a cycle, no writes during an overflow, drops only
in an overflow, OVERFLOW and flush entries never in one cycle (``idl_ite_filter_chk``); no
write beyond the free space, free-space flags equal to the compares of the count they stand
for, and a held read record (``idl_ite_recbuf_chk``); a one-hot hit
vector set only for a discontinuity and naming an entry that holds the pair, pairwise
distinct valid entries, a held stage-4 register (``idl_addr_comp_chk``); the repeat history
equal to a shadow built from the records taken (the ``HIT`` indices since the message
opened or since its last non-``HIT`` record) and present only in an open message, a run
only in an open message with at least its period of records in the history and a count
below its limit, a ``HIT`` joining the run only when equal to the entry one period back and
never leaving a run it matches, a ``HIT`` in the history opening a run of the smallest
matching period and one outside it opening none, the open message with its written run
within 32 bytes, the message register loaded only when empty, flush completion only after
an accepted flush message (``idl_ite_enc_chk``). ``idl_ite_filter_chk`` also drops whole cycles only (a cycle that
drops writes nothing) and replays the entries written in stream order: no event or
privilege change between a restart (enable, OVERFLOW marker, SYNC_END) and the next
SYNC_START, no SYNC_END without a SYNC_START since the restart, and a trap with unknown
handler only on a flush entry with SYNC_END.

With the filter, ``idl_ite_filter_chk`` also replays the off records: a ``TRACE_OFF`` and
its ``SYNC_END`` only with a ``SYNC_START`` since the restart (and a restart after them), the
PRIV of an on point only in an entry with its ``SYNC_START``, and a trap with unknown handler
in a slot entry only at an off point. ``idl_ite_seqx_chk`` (bound by ``bind_ite_seqx.sv``)
checks the sequencer state's crossing: a transfer starts only while the cell is free and
always when it is free and the state differs from the one sent, ``sent_q`` changes only
then and to the state sent, the core side answers at once, and ``seq_q`` changes only at
an arrival, to the payload, which equals ``sent_q``; the cell's own protocol is checked by
``idl_cdc_req_ack_chk``. The invariants that :doc:`filter` lists for a checker of the
filter decisions (reasons, no entry in an off period, ``on`` 0 between off and on points)
are not all checked here.

For the flush of a disable, ``idl_ite_filter_chk`` checks that it waits only while an
overflow is open or the buffer has no free entry beyond the cycle's slots, that no slot is
taken while it waits, that its entry is a register flush asking for SYNC_END exactly when a
SYNC_START was written since the restart (unless the OVERFLOW marker ends it), and that
after it nothing but flush entries is written until the next enable. ``idl_ite_chk``
checks that the entry is written within ``16 * (RETIRE_WIDTH + 2)`` cycles in which the
message link is not held by the packetizer (the worst case counted from the structure is
``9 * (RETIRE_WIDTH + 2)``: ``RETIRE_WIDTH + 1`` entries of up to three records to pop
behind three records in stages 2 to 4, at most three such cycles a record), that
``ITE_FLUSH[0]`` reads 1 from the cycle after the request and falls only after a register
flush completion, and that the pipeline clock gate is open while a register flush is in
progress.

Choices where the specification leaves room
-------------------------------------------

These choices are the encoder's; the reference model must make the same ones.

* The periodic SYNC point is checked after a slot's event and privilege change are counted,
  so a slot whose event reaches ``SYNC_PERIOD`` carries the SYNC_START itself; a trap slot
  holds the count at the period and the next retired instruction carries it. Events for
  the count are completed discontinuities, traps and privilege changes.
* Privilege changes are detected only at retired instructions (not at trap slots), against
  the last retired instruction; none is reported before the first SYNC_START after a
  restart.
* Overflow drops whole cycles: a cycle whose slot entries do not all fit drops them all.
* The OVERFLOW marker is written ahead of the slots of the first cycle with
  ``RETIRE_WIDTH + 1`` free entries. The event pending at that moment, and every event
  completed from there up to and including the slot of the restarting SYNC_START, is
  discarded and not counted (the restart rule). The OVERFLOW count therefore covers the
  events of the dropped cycles only.
* A SYNC point met while dropping clears the restart flag like a written one; it is dropped
  and not counted, and the OVERFLOW that follows restarts the decoder again.
* A flush that waits during an overflow, or arrives in the cycle of the OVERFLOW marker,
  ends with the marker: the OVERFLOW message carries ``msg.flush``, with no SYNC_END.
* A flush entry needs a free entry behind the cycle's slots; while it waits, slots of later
  cycles are written before it, and its SYNC_END carries the last pc retired by then.
* A trap with unknown handler (pending at a SYNC_END) takes the timestamp of the flush
  entry's cycle, like the SYNC_END.
* Repeat folding (:doc:`stream`, Repeat folding) fixes every choice: a ``HIT`` that matches
  the open run's period joins it even if it also matches a shorter period; otherwise the
  smallest matching period opens a new run; a run of period 2 to 4 and count 1 is written as
  its ``HIT``; a run is written at once at its limit (8192 for period 1, 1024 otherwise) and
  the next ``HIT`` may open a new run at once; a ``HIT`` whose grown run does not fit closes
  the message and opens the next one as a ``HIT``; the history never spans two messages.
* SYNC_END is emitted only if a SYNC_START was written since the last enable, OVERFLOW or
  SYNC_END. A disable is not a restart for this rule; its own flush with SYNC ends the
  stream, so a later flush while disabled finds no SYNC_START to close.
* The flush of a disable is requested in the cycle after the edge that accepts the write,
  so it lands behind the slots retired in the write's cycle (the last ones traced, also
  their event and privilege change). While its entry waits for room, the pending event is
  kept, a re-enable does not take slots until the entry is written, and a further disable
  joins it.
* The timestamp of a record is the cycle of the slot that completes it; flush messages take
  the timestamp of the cycle their entry is written (the entry is behind the slots of the
  cycle before). The OVERFLOW marker, written ahead of the slots of the cycle before its
  write, takes those slots' retirement cycle (Overflow), so that no packet of the source is
  stamped below the one before it.
* Slots sampled while ``EN`` is set are all traced; stage 1 applies ``EN`` as registered
  with them.

What was run
------------

The filter (compare stage, trace state, off and on points, entries of up to five records,
registers, the sequencer state's crossing) and the OVERFLOW marker's timestamp, on the RTL as
described here:

* ``make lint`` (Verilator ``-Wall``, slang, Verible format) and ``make elab`` in both
  configurations: clean.
* ``make synth-unit UNIT=ite CONFIG=main SYN_BUILD=build/syn`` on commit ``45108aa`` (no
  uncommitted change under ``rtl/``), slow corner, after synthesis: 53,710 cells,
  7,264.6 um2 (43,822 cells and 6,044.6 um2 before the filter, :doc:`synthesis`); worst
  setup slack +597.3 ps, port to port from ``trace_dis_i`` to ``idle_o`` (before: +699.4 ps,
  ``flush_req_i`` to ``idle_o``); register to register +808.5 ps, ``evcnt_q`` into a buffer
  entry in stage 1 (before: +983.8 ps, the same path); input to register +859.7 ps
  (``reg_addr_i`` into a filter register); hold +78.2 ps. The compare stage's condition
  register is not among the 30 worst endpoints (all +808.5 to +810.5 ps, into the record
  buffer), so the 64-bit compares meet 2220 ps with more than 0.8 ns in hand; the fast
  corner's worst is +710.8 ps. The area grows by the compare stage and condition register,
  the 640 flops of the range, start and stop registers and the wider buffer entries.
* ``tb_ite`` (``dv/ite/tests.list``, 48 runs over both configurations, ``--coverage``,
  checkers bound): 35 passed, 13 failed, no checker assertion. Eleven failures are the
  reference model's bound on the OVERFLOW message's timestamp (``ite_model``: the write
  cycle of the marker, which is one cycle above the SYNC_START behind it whenever that
  SYNC_START is in the exit cycle's slots, so the model accepts only the decreasing
  timestamps), which rejects the marker's timestamp of Overflow above (``ite_sync``,
  ``ite_overflow``, ``ite_ovfq``, ``ite_disreen``, ``ite_fullrate``, ``ite_seqrep``,
  ``ite_seqrep_s3``); the two ``ite_disovf`` runs end in the model's resynchronization after
  a re-enable (no slot the SYNC_START names can be the first traced). The same bench on a
  copy of this RTL in which only the marker is stamped as before (with the write cycle):
  48 passed, so the 13 failures follow from the marker's timestamp alone, and with the
  filter registers at reset the stream is the one of the encoder without the filter, one
  cycle later. The commit before the filter, with the new marker timestamp alone: 34
  passed, 14 failed: the same bound in 12 of them (``ite_random_s3_main`` too) and the
  ``ite_disovf`` message in both ``ite_disovf`` runs.
* ``tsl_model_crc_m`` (``dv/tslink/tests.list``, ``--coverage``): failed on the RTL before
  the marker change (the OVERFLOW message stamped one cycle above the SYNC behind it, seed 8,
  and seeds 9 and 10 run from the same build), passed with it (seeds 8, 9 and 10), on the
  commit before the filter.
* 34 runs of ``dv/tb/tests.list`` and ``dv/tslink/tests.list`` on commit ``45108aa`` with
  ``--coverage`` (``top_discovery``, ``top_kernels_{crc32,fir,matmul,sort,memcpy,loop20k}_m``,
  ``top_kernels_s``, ``top_multi_a_m``, ``top_multi_b_m``, ``top_random_s1``,
  ``top_random_s2``, ``top_random_fullrate_m``, ``top_overflow``, ``top_flush``,
  ``top_flush_live``, ``top_flush_s3``, ``top_stop_flush``, ``top_reset``, ``top_traps``
  in both configurations where listed, ``top_wrap_s``, ``tsl_model_m``, ``tsl_model_crc_m``,
  ``tsl_crc``): 28 passed, 6 failed (``top_random_s1_m``, ``top_flush_m``, ``top_reset_m``,
  ``top_flush_s3_m``, ``top_random_fullrate_m``, ``top_overflow_s``), every one at the
  same OVERFLOW timestamp bound of the reference model as ``tb_ite`` (one cycle below the
  model's write-cycle bound); no other failure and no checker assertion. The top-level
  runs were not repeated with the marker stamped as before, and not on the commit before
  the filter.
* A directed simulation outside the repository (``idl_ite`` with its checkers, main
  configuration, message bytes read by hand against :doc:`filter`): the release-1 stream
  with the filter at reset; privilege mask U only with a trap into M (``TRAP nh = 7``,
  ``TRACE_OFF(PRIV)``, ``SYNC_END`` at the last traced instruction, ``SYNC_START`` and
  ``PRIV(U)`` after the ``mret``); start and stop points (``START == STOP``, stop at slot 0
  and start at slot 1, start in another privilege with its ``PRIV``); an include range
  with an off and on point per discontinuity; a sequencer mask with the state changing; M
  only with the handler as the on point; an overflow whose off point was dropped, with the
  on point after the ``OVERFLOW``; ``ITE_FILT_STATUS``, ``ITE_OFF_COUNT`` and the
  ``PSLVERR`` of a quasi-static write while enabled. No checker fired; every record was as
  the page specifies.

Timing of the core-clock paths of stage 1 (registered free-space flags, precomputed sums of
the periodic-SYNC and OVERFLOW counts, entry placement from the slots' needs, registered
drop number), on the RTL as described here:

* ``make lint`` and ``make elab`` in both configurations: clean.
* ``make synth-unit UNIT=ite`` (main, slow corner, before placement), before and after the
  change: register to register from +612.2 ps (record buffer count into a buffer entry) to
  +983.8 ps (``evcnt_q`` into a buffer entry), into ``drop_cnt_q`` from +644.1 ps to
  +1437.3 ps, 43,323 to 43,822 cells; the worst path of the unit is now the port-to-port
  ``flush_req_i`` to ``idle_o`` (+699.4 ps). The figures, and what they leave open for the
  whole design, are in :doc:`synthesis` (Instruction encoder in the whole design).
* ``tb_ite`` (``dv/ite/tests.list``, 46 runs over both configurations, checkers bound): all
  passed. The bench checks every message against the reference model, so the stream is the
  one specified, as before the change.
* ``top_discovery``, ``top_kernels``, ``top_multi_a``, ``top_multi_b``, ``top_random_*``,
  ``top_overflow``, ``top_flush*`` and ``top_reset`` (25 runs of ``dv/tb/tests.list`` over both
  configurations, after ``make cases``): all passed. ``top_kernels_m``, ``top_kernels_s``,
  ``top_overflow_m``, ``top_overflow_s`` and ``top_random_fullrate_m`` were also run from a
  copy of the tree before the change, with the same bench: every figure they print is the
  same in both (bits per retired instruction of each kernel, average 0.307 at main and 0.540
  at smallest, OVERFLOW packets 111, 111, 110 and 111 per core at main and 40 at smallest,
  1.706 bits per instruction in the full-rate run), so the overflow points, and with them
  the drop counts, did not move.

Repeat folding (stage 4 with the history and ``SEQ_REPEAT``), on the RTL as described here:

* ``make lint`` and ``make elab`` in both configurations: clean
  (Verilator ``-Wall``, slang, Verible format, Yosys ``check -assert``).
* ``make synth-unit UNIT=ite`` (flow and constraints of :doc:`synthesis`, on the commit of
  the encoder change), slow corner, before placement: main, 43,323 cells, 6,014 um2, worst
  setup slack +612.2 ps (register to register, record buffer count into a buffer entry,
  outside stage 4), hold +97.1 ps; smallest, 23,871 cells, 3,340 um2, worst +719.7 ps
  (``flush_req_i`` to ``idle_o``). The worst path into a stage-4 register, queried by hand
  with OpenSTA on the same netlists, has +1036.7 ps at main and +1272.2 ps at smallest (run
  count into the open-message payload); the worst through the history registers +1105.2 ps
  and +1358.6 ps. Stage 4 meets 2220 ps with about 1.0 ns in hand.
* A directed simulation outside the repository: ``idl_ite_enc`` alone with its
  checker bound, random record streams (HIT patterns of period 1 to 4 that change at random,
  random HITs, MISS and PRIV records, SYNC and flush records, idle gaps, a packetizer that
  accepts at random), about 300,000 records in all. Every ``PKT_INST`` payload was decoded by
  an independent script written from :doc:`stream` (expansion rules) and compared with the
  records driven, and re-encoded by the same script from its records (folding rules); with
  no gaps the whole stream, message boundaries included (room rules), was compared with the
  script's encoder. No difference and no checker failure; runs of 8192 and 1024 were reached.
  Each of five deliberate faults in a copy of the RTL made a checker assertion fire: the
  largest matching period instead of the smallest (``a_open_smallest``), the history kept
  across a MISS (``a_hist_shadow_v``), no growth check (``a_fits``), a period-2 limit of 1025
  (``a_run_limit``), a join compared against ``H[1]`` only (``a_join_taken``).
* ``tb_ite`` (``dv/ite/tests.list``, 43 tests over both configurations, with the reference
  model and decoders that read ``SEQ_REPEAT``, including ``ite_seqrep``): all passed.
* ``top_kernels_m``, ``top_kernels_s``, ``top_random_s1_m`` and ``top_random_s1_s``: all
  passed. Bits per retired instruction at main (four cores per kernel): crc32 0.272, fir
  0.253, matmul 0.290, sort 0.252, fsm 0.814, memcpy 0.069, loop20k 0.204 (2.327 before),
  average 0.308 (0.627 before); at smallest the average is 0.540 (0.840 before), loop20k
  0.198. With the encoder before this change and the same bench, run from a copy of the tree
  on the kernels its model still accepts, crc32, fir, matmul and memcpy give the same sink
  bytes as with repeat folding (the matmul and memcpy figures above differ from the earlier
  ones by other changes to the tree, not by the encoder).
* Every test of ``dv/tb/tests.list`` (68, both configurations): 66 passed; ``top_wrap_s``
  and ``top_random_fullrate_m`` failed as listed in :doc:`known_issues` (``top_wrap_s``
  because ``loop20k``'s folded trace no longer fills the 4 KiB sink).

Before repeat folding, on the RTL with the flush of a disable, in build folders of its own:

* ``verilator --lint-only -Wall lint/verilator.vlt -f rtl/idl_dts.f --top-module idl_dts``
  and ``slang -f rtl/idl_dts.f --top idl_dts`` with the parameters of both shipped
  configurations: no warning.
* ``make elab-main elab-smallest`` (Yosys ``read_slang``, ``proc``, ``check -assert``):
  clean.
* ``verible-verilog-format --verify`` on every file of the unit and its checkers: clean.
* The unit tests of ``tb_ite`` (``dv/ite/tests.list``, 33 tests over both configurations,
  checkers bound, with the reference model as it stood at the time of the run, which
  follows the flush of a disable): all passed. The flush, restart and random tests
  (``flush``, ``noend``, ``flushbusy``, ``flushpipe``, ``flushtrap``, ``ovflush``,
  ``random``) also passed with seeds 2 to 5 in both configurations. With the same bench and
  model, the RTL before this change failed ``ite_flush`` and ``ite_noend`` in both
  configurations (no SYNC_END at a disable).
* The top-level tests ``top_kernels``, ``top_traps``, ``top_random_s1``, ``top_overflow``,
  ``top_flush``, ``top_flush_live``, ``top_stop_flush`` and ``top_flush_s3`` of
  ``dv/tb/tests.list`` in both configurations, and ``top_flush_s3_ovf_m`` (listed xfail):
  all passed.
* A directed simulation outside the repository (both widths, checkers bound),
  reading the message bytes: a disable after a traced run (SYNC_END with the pc retired in
  the write's cycle, the instruction after the write not traced, the clock gated after the
  flush), writes of ``EN`` that request nothing, a disable with nothing retired since the
  enable (marker only), a trap pending at the disable (``TRAP`` with ``nh = 7``, then the
  SYNC_END), a pending discontinuity (discarded), a disable on a full buffer with a
  re-enable while its flush waits (the old stream ends with its SYNC_END, the new one starts
  with the first instruction after the flush), the same with a pending interrupt, a disable
  during an overflow (ends at the OVERFLOW message), a disable joining a waiting
  ``ITE_FLUSH`` (one flush-flagged message), and two slots in the write's cycle. Each new
  checker assertion was seen to fire on a deliberately broken copy of the RTL (disable
  request missing from the gate enable, no ingress block while the flush waits, flush of a
  disable without SYNC).
* Later, with the RTL unchanged: the whole ``dv/ite/tests.list`` (43 runs, with
  ``ite_fullrate``, a one-instruction loop of taken branches at full rate from the enable,
  which overflows the buffer at ``RETIRE_WIDTH`` 2 with the output ready): all passed;
  ``ite_fullrate`` also with seeds 2 to 8 in both configurations. Every ``top_`` run of
  ``dv/tb/tests.list`` and ``dv/msink/tests.list`` in both configurations passed, except
  ``top_random_fullrate_m`` (xfail, a scoreboard fault, :doc:`known_issues`). A broken copy
  of stage 1 that drops the slots of the first cycle after ``EN`` rises failed
  ``ite_disreen`` and ``ite_disovf`` in both configurations; ``ite_fullrate`` does not
  catch it, since the bench keeps retirement quiet around the enable write.

Synthesis and timing of the unit were not run for this page; the figures under Timing are
logic-depth estimates. The flush of a disable adds one flop in the register slice, one in
stage 1 and an AND on the ingress enable, outside the stage-1 slot chain.
