Trace stream
============

This page defines every byte that the subsystem writes into a sink: the retirement ingress
that the instruction encoder observes, the records and messages of each source, the packet
that the packetizer builds from a message, the word link into the funnel, and the funnel
stream that the sinks store. The RTL package ``idl_pkg`` holds the same encodings under the
names used here. Multi-byte fields are little-endian everywhere: the first byte in the stream
is the least significant.

.. contents::
   :local:

Retirement ingress
------------------

Each core drives ``RETIRE_WIDTH`` slots per core-clock cycle. Slot 0 is the oldest. A slot is
``{valid, pc[63:0], itype[2:0], priv[1:0], cause[7:0]}``. There is no ready signal. Any slot
may be invalid in a cycle in which a later slot is valid; the valid slots keep their order.

.. list-table:: Instruction types (``itype_e``)
   :header-rows: 1

   * - Name
     - Code
     - Meaning
   * - ``ITYPE_SEQ``
     - 0
     - Sequential instruction: the next instruction is the following one in memory.
   * - ``ITYPE_BR_NT``
     - 1
     - Conditional branch, not taken. Treated as sequential.
   * - ``ITYPE_BR_T``
     - 2
     - Conditional branch, taken. A discontinuity.
   * - ``ITYPE_JUMP``
     - 3
     - Direct jump. A discontinuity.
   * - ``ITYPE_JUMP_IND``
     - 4
     - Indirect jump, including returns. A discontinuity.
   * - ``ITYPE_XRET``
     - 5
     - Trap return. A discontinuity.
   * - ``ITYPE_EXC``
     - 6
     - Trap slot, synchronous exception. ``pc`` is the epc; the instruction at epc did not
       retire. ``cause`` is the exception code.
   * - ``ITYPE_INT``
     - 7
     - Trap slot, interrupt. ``pc`` is the epc (the next instruction that would have
       retired); ``cause`` is the interrupt code.

``priv`` is the privilege level the slot executed at (0 user, 1 supervisor, 3 machine). For a
trap slot it is the level before the trap.

The **target** of a discontinuity or of a trap is the address of the next valid slot after
it, in the same cycle or a later one: that slot's ``pc`` if it is an instruction, its epc if it
is a trap slot. A target that is itself a discontinuity is paired with its own target in turn,
so a taken branch in slot 0 whose target is a taken branch in slot 1 yields two records.

Instruction records
-------------------

The instruction encoder filters the slots into **events**. A slot completes at most one
control-flow event (a discontinuity or a trap); a privilege change and a SYNC point may be
attached to the same slot:

* a *discontinuity* ``{branch, target}`` when the pending discontinuity's target arrives;
* a *trap* ``{epc, cause, interrupt, handler}`` when the pending trap's handler arrives;
* a *privilege change* at the slot whose ``priv`` differs from the previous instruction's;
* a *SYNC point* at a retired instruction, when a SYNC is due (see below).

An event completed by a slot, its privilege change and its SYNC point are all attached to that
slot and are emitted in that order.

Every event passes through the address compressor, which keeps two pieces of state that a
decoder mirrors exactly:

* the **target dictionary**, ``DICT_ENTRIES`` entries, each a pair ``{branch, target}``, with a
  write index that starts at 0;
* the **slice reference** ``R``, the last address emitted in sliced form.

A discontinuity whose pair is in the dictionary (both addresses equal, in a valid entry) is a
**hit** and is emitted as the entry's index. Otherwise it is a **miss**: the pair is written
into the entry at the write index, the write index advances by one (modulo ``DICT_ENTRIES``,
FIFO replacement), and both addresses are emitted sliced. A hit does not change the
dictionary. Traps do not use the dictionary.

**Slicing.** An address ``A`` is split into four 16-bit slices. ``n`` is the position of the
highest slice in which ``A`` differs from ``R``, plus one (``n = 0`` when ``A == R``). The
record carries ``n`` and the low ``n`` slices (``2n`` bytes, little-endian); a decoder
rebuilds ``A = {R[63:16n], slices}``. Then ``R := A``. In a miss, the branch is sliced
against ``R`` first and the target against the branch. In a trap, the epc first, then the
handler.

.. list-table:: Record encodings inside a ``PKT_INST`` payload
   :header-rows: 1

   * - Name
     - Bytes
     - Layout
   * - ``HIT``
     - 1
     - ``00ii_iiii``: dictionary index ``i``.
   * - ``REPEAT``
     - 1 or 2
     - ``010c_cccc``: the previous ``HIT`` occurs ``c+1`` more times (1 to 32);
       ``011c_cccc cccc_cccc``: ``{c[12:8] from byte 0, c[7:0] from byte 1} + 1`` more times
       (1 to 8192). A ``REPEAT`` may follow a ``REPEAT``; each adds to the same run.
   * - ``MISS``
     - 1 + 2(nb + nt)
     - ``10bb_bttt`` with ``nb = bbb`` and ``nt = ttt`` (0 to 4 each), then ``nb`` branch
       slices, then ``nt`` target slices.
   * - ``TRAP``
     - 3 + 2(ne + nh)
     - Byte 0 ``110i_0eee``: ``i`` interrupt, ``ne = eee``; byte 1 cause; byte 2
       ``0000_0hhh``: ``nh = hhh``; then ``ne`` epc slices, then ``nh`` handler slices.
       ``nh = 7`` means the handler is unknown (the trap was pending at a ``SYNC_END``): no
       handler slices follow and ``R`` is left at the epc.
   * - ``PRIV``
     - 1
     - ``1110_00pp``: the privilege level is ``pp`` from the next instruction on.

Codes ``1110_01xx`` to ``1111_1111`` are reserved. Only identical ``HIT`` records fold into a
``REPEAT``; the encoder keeps the run open until a different record arrives, the count reaches
8192, or the message closes. After a run of 8192 the encoder emits the ``REPEAT`` at once and
an identical ``HIT`` starts a new ``HIT`` record; a decoder also accepts a ``REPEAT`` after a
``REPEAT``. A ``HIT`` that would grow the open run's ``REPEAT`` from one byte to two when only
one payload byte is free closes the message, and the ``HIT`` opens the next one.

Privilege changes are detected at retired instructions only (not at trap slots), against the
last retired instruction. After a restart (enable, ``OVERFLOW``, ``SYNC_END``) no event and no
privilege change is emitted before the restarting ``SYNC_START``, which carries the privilege
itself; an event completed at or before it is discarded.

Instruction messages
--------------------

The encoder's stage 4 packs records into messages of up to ``MSG_BYTES`` (32) payload bytes.
A record never spans two messages. An open ``PKT_INST`` message closes when the next record
does not fit, before a ``SYNC`` or ``OVERFLOW`` message, after ``IDLE_CLOSE`` core cycles with
no record, and on flush. Each message carries the timestamp of the retirement cycle of its
first record.

.. list-table:: Messages of an instruction source
   :header-rows: 1

   * - Packet type
     - Payload
   * - ``PKT_SYNC`` (0x1)
     - 9 bytes: byte 0 ``0000_0kpp`` (``k`` = kind, ``pp`` = privilege), bytes 1..8 pc.
       Kind ``SYNC_START`` (0): pc is the next instruction to retire. Kind ``SYNC_END`` (1): pc
       is the last instruction retired. Both clear the dictionary (all entries invalid, write
       index 0) and set ``R := pc``.
   * - ``PKT_INST`` (0x2)
     - 1 to 32 bytes of records. (A flush with nothing to send hands the packetizer a
       marker-only message, flagged flush with no payload; it produces no packet.)
   * - ``PKT_OVERFLOW`` (0x3)
     - 2 bytes: number of records dropped, saturating at 65535.

**When a SYNC is emitted.**

* ``SYNC_START`` before the first instruction retired after the encoder is enabled, after an
  ``OVERFLOW`` and after a ``SYNC_END``;
* ``SYNC_START`` periodically: events (discontinuities, traps and privilege changes) are
  counted from the last SYNC; the slot whose event reaches ``SYNC_PERIOD`` carries the
  ``SYNC_START`` before its instruction (or, for a trap slot, before the next retired
  instruction);
* ``SYNC_END`` on a flush that asks for a SYNC (quiesce and sink stop do, and so does
  clearing ``ITE_CTRL.EN``: a disabled encoder's stream ends at the last instruction retired
  while it was enabled), with the last retired pc, if a ``SYNC_START`` was emitted since the
  last enable, ``OVERFLOW`` or ``SYNC_END`` (otherwise the decoder already has no ``next_pc``
  and nothing is emitted). A discontinuity still waiting for its target is discarded (the
  ``SYNC_END`` covers its branch). A trap still waiting for its handler is emitted first as a
  ``TRAP`` record with ``nh = 7`` (handler unknown). The ``SYNC_START`` that follows restarts
  the decoder.

**Overflow.** When the record buffer behind stage 1 has no room for a cycle's events, they
are dropped (the core is never stalled) and counted. As soon as ``RETIRE_WIDTH + 1`` entries
are free, the encoder writes an ``OVERFLOW`` message carrying the count of dropped events; the
next retired instruction gets a ``SYNC_START``. A discontinuity or trap pending when the
``OVERFLOW`` message is written is discarded and not counted, and SYNC points are not
counted. A flush that arrives while events are being dropped completes after the
``OVERFLOW`` message; by the rule above it emits no ``SYNC_END``.

**Timestamps.** A record's timestamp is that of the cycle of the slot that completes it;
``OVERFLOW`` and flush-only messages take the timestamp of the cycle their entry is written.
A message carries the timestamp of its first record.

**Decoding.** A decoder keeps ``next_pc`` (possibly unknown), the dictionary and ``R``, and
steps through sequential instructions by the instruction length (4 bytes for the programs the
project's tests run; a decoder for compressed code takes lengths from the program image):

* ``SYNC_START{pc}``: if ``next_pc`` is known, emit ``next_pc`` up to but excluding ``pc``;
  ``next_pc := pc``.
* ``SYNC_END{pc}``: if known, emit ``next_pc`` through ``pc``; ``next_pc`` becomes unknown.
* ``HIT``/``MISS{b, t}``: if known, emit ``next_pc`` through ``b``; ``next_pc := t``.
* ``TRAP{epc, h}``: if known, emit ``next_pc`` up to but excluding ``epc``; ``next_pc := h``,
  or unknown when the handler is unknown (``nh = 7``).
* ``OVERFLOW``: ``next_pc`` becomes unknown; dictionary and ``R`` are invalid until the next
  SYNC. A reconstructed sequence therefore has one gap per ``OVERFLOW``.

Packets
-------

The packetizer turns one message into one packet::

   byte 0        {type[3:0], 0, tsn[2:0]}
   byte 1        payload length L (0..32)
   bytes 2..     tsn timestamp bytes, least significant first
   then          L payload bytes

``tsn`` is the number of low-order timestamp bytes that differ from the previous packet of the
same source: the position of the highest differing byte plus one, 0 when equal. A decoder
rebuilds ``ts = {prev_ts[47:8 tsn], field}``. ``PKT_SYNC`` packets and the first packet after
reset always carry all six bytes. A packet is at most 40 bytes (``MAX_PKT_BYTES``).

.. list-table:: Packet types (``pkt_type_e``); nibbles 0x0 and 0xF are never types
   :header-rows: 1

   * - Name
     - Code
     - Source
     - Payload
   * - ``PKT_SYNC``
     - 0x1
     - all
     - instruction: as above; bus: 1 byte, current mode; system: 1 byte, trigger-unit state
       (System records)
   * - ``PKT_INST``
     - 0x2
     - instruction
     - records
   * - ``PKT_OVERFLOW``
     - 0x3
     - instruction, bus, system
     - 2 bytes, dropped records (system: dropped events)
   * - ``PKT_BUS``
     - 0x4
     - bus
     - bus records (specified with the bus trace encoder, not yet built)
   * - ``PKT_MODE``
     - 0x5
     - bus
     - 1 byte ``{forced, 0000, mode[2:0]}`` (not yet built)
   * - ``PKT_TRIGGER``
     - 0x6
     - system
     - 1 byte, trigger cause (System records)
   * - ``PKT_SEQ``
     - 0x7
     - system
     - 1 byte, sequencer state change (System records)
   * - ``PKT_RUNCTL``
     - 0x8
     - system
     - 1 byte ``{event[3:0], core[3:0]}`` (System records)
   * - ``PKT_SWSTIM``
     - 0x9
     - system
     - 1 to 4 bytes written by software (System records)

System records
--------------

The system message source (:doc:`sys_src`, source number 8) writes these packets. Each
payload is given byte by byte; reserved bits are 0.

.. list-table:: Payloads of the system source
   :header-rows: 1

   * - Packet type
     - Bytes
     - Payload
   * - ``PKT_SYNC`` (0x1)
     - 1
     - byte 0 ``0000_tass``: ``ss`` sequencer state, ``a`` armed, ``t`` triggered (the trigger
       unit's state in the cycle of the event). Written when ``SYS_CTRL.EN`` rises, every
       ``SYS_SYNC_PERIOD`` system cycles, after an ``OVERFLOW``, and as the last message of a
       flush that asks for a SYNC. Carries all six timestamp bytes (:doc:`pktz`).
   * - ``PKT_OVERFLOW`` (0x3)
     - 2
     - bytes 0..1: number of events dropped, saturating at 65535. Always followed by a
       ``PKT_SYNC``.
   * - ``PKT_TRIGGER`` (0x6)
     - 1
     - byte 0 ``0000_epss``: ``ss`` sequencer state after the trigger cycle, ``p`` fired on
       entering the final state, ``e`` fired on the trigger event (both may be set).
   * - ``PKT_SEQ`` (0x7)
     - 1
     - byte 0 ``000r_ppnn``: ``nn`` new state, ``pp`` previous state, ``r`` the change is an arm
       (new state 0, possibly equal to the previous one).
   * - ``PKT_RUNCTL`` (0x8)
     - 1
     - byte 0 ``eeee_cccc``: ``cccc`` core number, ``eeee`` event: 1 core halted, 2 core
       resumed; other codes reserved.
   * - ``PKT_SWSTIM`` (0x9)
     - 1 to 4
     - the low n bytes written to ``SYS_STIMn``, byte 0 first.

Within one system cycle the events are written in the order ``OVERFLOW``, ``SYNC``, ``SEQ``,
``TRIGGER``, ``RUNCTL`` (by core, halted before resumed), ``SWSTIM``, and all carry that
cycle's timestamp. A flush ends with a ``PKT_SYNC`` (flush with SYNC) or only a flush marker.
A decoder of the system source ignores its packets before its first ``PKT_SYNC``, like any
other source.

Word link
---------

Between a packetizer and the funnel, through the source's dual-clock FIFO, a packet travels as
``FUNNEL_W``-bit words ``{data, nbytes, eop, marker}``. A packet starts at byte 0 of a word;
all its words are full except the last, which carries ``eop`` and ``nbytes`` valid low-order
bytes. The packetizer writes a packet into the FIFO only when all its words fit, and then on
consecutive cycles. After the last packet of a flush it writes a **flush marker**: a word with
``marker`` and ``eop`` set and ``nbytes`` zero.

Funnel stream
-------------

The funnel writes a byte stream to the sinks as full ``FUNNEL_W``-bit words; byte ``k`` of a
word is ``data[8k+7:8k]``, and byte 0 is the earliest. At a **chunk boundary** the stream holds
one of these bytes:

.. list-table:: Bytes at a chunk boundary
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - ``FUN_PAD``
     - 0x00
     - Padding, skipped. Fills the rest of a word before a sync frame and at flush.
   * - source ID
     - 0xF0 + s
     - A chunk of source ``s`` begins: core ``i`` is ``s = i``, tap ``j`` is ``s = 4 + j``, the
       system source is ``s = 8``. Identical in every configuration.
   * - ``FUN_SYNC_BYTE``
     - 0xFF
     - First byte of an alignment sync frame: eight 0xFF bytes, starting at a word boundary.

A **chunk** is one source-ID byte followed by one or more whole packets of that source. An ID
byte starts every chunk; a chunk continues, without a new ID byte, while the same source is
granted again with no padding or sync frame in between. Since a packet header byte 0 is in
0x10 to 0xEF, the byte after a packet is unambiguous: another packet header of the same source, or a
chunk-boundary byte.

**Sync frames.** The funnel starts its stream with a sync frame after it is enabled, and
inserts one at the first chunk boundary after ``SYNC_FRAME_PERIOD`` bytes have been written
since the previous one started (ID, packet and sync-frame bytes count; ``FUN_PAD`` bytes do
not): it pads the current word with ``FUN_PAD`` up to the word
boundary, then writes the eight 0xFF bytes. The byte after a sync frame is a source ID.

**Flush.** When a flush marker of a source reaches the funnel, the funnel pads the current
word with ``FUN_PAD``, writes it, and acknowledges that source's flush.

**Decoding from anywhere.** A decoder given a wrapped buffer starts at its oldest word, looks
at word-aligned positions for eight 0xFF bytes, and parses from the byte after them: chunk
boundary bytes, then packets by their length. Eight aligned 0xFF bytes may also occur inside a
payload; a decoder confirms a candidate by parsing it without error up to the next sync frame
and tries the next candidate otherwise. Per source it ignores packets until that source's first
``PKT_SYNC``, which carries the full timestamp and, for an instruction source, the restart pc.
