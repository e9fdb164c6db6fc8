Trace stream
============

This page defines every byte that the subsystem writes into a sink: the retirement ingress
that the instruction encoder observes, the records and messages of each source, the packet
that the packetizer builds from a message, the word link into the funnel, and the funnel
stream that the sinks store. The RTL package ``idl_pkg`` holds the same encodings under the
names used here (the bus record layouts are in ``idl_bte_pkg``). Multi-byte fields are little-endian everywhere: the first byte in the stream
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
     - Period 1: ``010c_cccc``: ``c+1`` more records (1 to 32), each a copy of the record
       before it; ``011c_cccc cccc_cccc``: ``{c[12:8] from byte 0, c[7:0] from byte 1} + 1``
       more records (1 to 8192). See Repeat folding.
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
   * - ``TRACE_OFF``
     - 1
     - ``1110_01rr``: tracing goes off by a filter (:doc:`filter`), reason ``rr``
       (``off_reason_e``): 0 ``OFF_RANGE`` address ranges, 1 ``OFF_STOP`` stop point retired,
       2 ``OFF_PRIV`` privilege mask, 3 ``OFF_SEQ`` sequencer state. Always the last record of
       its message, followed by a ``SYNC_END``.
   * - ``SEQ_REPEAT``
     - 2
     - ``1111_ppcc cccc_cccc``: period ``P = pp + 2`` (2 to 4; ``pp = 11`` is reserved),
       ``{c[9:8] from byte 0, c[7:0] from byte 1} + 1`` more records (1 to 1024), each a copy
       of the record ``P`` positions before it. See Repeat folding.

Codes ``1110_1xxx`` (kept for the data-address records, ``IREC_DATA_PFX``, specified in
:doc:`dtrace` and not built) and ``1111_11xx`` are reserved, so the first byte of a record
is never 0xFF: a long loop of period 4 writes ``1111_1011 1111_1111`` pairs, not the eight
0xFF bytes of a sync frame (Funnel stream). The RTL package ``idl_ite_pkg`` holds the
``SEQ_REPEAT`` encoding (the other records are in ``idl_pkg``).

Repeat folding
~~~~~~~~~~~~~~

A loop whose discontinuities all hit the dictionary produces the same short sequence of
``HIT`` records on every iteration. The encoder folds a sequence of period 1 to 4 records
into one repeat record: ``REPEAT`` for period 1, ``SEQ_REPEAT`` for periods 2 to 4. Folding
of identical ``HIT`` records into a ``REPEAT`` is the period-1 case of the rules below; the
``REPEAT`` encoding and its meaning are unchanged (the last paragraph says where the
encoder's choices differ from the earlier rule).

**Repeat history.** Encoder and decoder keep the same history of ``HIT`` records, in the
order of the expanded stream (every record a repeat record stands for counts as a ``HIT``);
only the last four matter. ``H[1]`` is the most recent ``HIT``, ``H[4]`` the fourth most
recent. The history holds only ``HIT`` records of the current ``PKT_INST`` message that follow its
last ``MISS``, ``TRAP`` or ``PRIV`` record: every message starts with an empty history, and a
``MISS``, ``TRAP`` or ``PRIV`` record empties it. It never spans two messages.

**Expansion.** A repeat record of period ``P`` and count ``C`` stands for ``C`` ``HIT``
records, produced one after another: each is a copy of ``H[P]`` at the moment it is produced,
and then enters the history as ``H[1]``. So ``A B SEQ_REPEAT(P=2, C=3)`` is ``A B A B A``,
``A B C SEQ_REPEAT(P=3, C=6)`` is ``A B C A B C A B C``, and ``A REPEAT(C=2)`` is
``A A A``. The count is in records, so a sequence may end inside its period. A repeat record
whose ``P`` exceeds the number of records in the history (for instance one that opens a
message or follows a ``MISS``) is a decoding error. Consecutive repeat records expand one
after the other, each against the history the previous one left (a ``REPEAT`` after a
``REPEAT`` adds to the same run).

**Which sequences fold.** The encoder holds at most one open **run** ``{P, C}``: the last
``C`` ``HIT`` records of the open message, folded at period ``P`` and not yet written. For
each ``HIT`` record ``X``, with ``H`` the history before ``X``:

1. If a run is open and ``X`` equals ``H[P]``, ``X`` joins the run: ``C := C + 1``.
2. Otherwise the open run, if any, is written (below). Then ``X`` opens the run ``{Q, 1}``,
   where ``Q`` is the smallest of 1 to 4 for which ``H`` holds at least ``Q`` records and
   ``X`` equals ``H[Q]``; when there is no such ``Q``, ``X`` is written as a ``HIT`` record.
3. ``X`` enters the history.

A ``MISS``, ``TRAP`` or ``PRIV`` record writes the open run first, then itself, and empties
the history.

**Writing a run.** A run of period 1 is written as a ``REPEAT`` of count ``C`` (one byte up
to 32, two bytes from 33). A run of period 2 to 4 is written as a ``SEQ_REPEAT`` of ``P`` and
``C`` when ``C`` is 2 or more; with ``C = 1`` it is written as the one ``HIT`` record it
stands for (``H[1]``: one byte instead of two; the decoder's history is the same either way).

**When a run closes.** The open run is written, and ends, when

* a ``HIT`` arrives that does not join it (rule 2), or a ``MISS``, ``TRAP`` or ``PRIV``
  record arrives;
* its count reaches its limit, 8192 for period 1 and 1024 for periods 2 to 4: it is written
  at once, and the next ``HIT`` goes by rule 2 against the history (so it may open a new run
  of any period at once);
* the message closes, for any of the reasons in Instruction messages (the next record does
  not fit, before a ``SYNC`` or ``OVERFLOW`` message, ``IDLE_CLOSE``, a flush): the run is
  written as the last record of the closing message. The next message starts with an empty
  history and no run.

**Room in the message.** The open message always has room for its open run as it would be
written at that moment. A record arriving under rule 2, or a record that is not a ``HIT``,
is placed with the written run in front of it, and both must fit; a ``HIT`` under rule 2
counts as one byte whether it is written or opens a run (a run ``{Q, 1}`` is written as one
byte). When they do not fit, the message closes with the run written, and the record opens
the next message (a ``HIT`` there is written as a ``HIT``: the history is empty). A ``HIT``
that joins the run under rule 1 but would make the written run longer than the bytes free
(period 1 from count 32 to 33, periods 2 to 4 from count 1 to 2) closes the message with the
run as it stands, and opens the next message as a ``HIT`` record.

**Period 1 against the earlier rule.** The ``REPEAT`` record is kept and subsumed: a decoder
that knows only ``REPEAT`` reads every stream without ``SEQ_REPEAT`` as before. Where rule 2
never opens a run of period 2 to 4 (no ``HIT`` equal to ``H[2]``, ``H[3]`` or ``H[4]`` and
not to ``H[1]``), the encoder writes the bytes that the earlier identical-``HIT`` rule wrote,
with one exception: after a run that closed at its limit of 8192, the next identical ``HIT``
opens a new period-1 run (a ``REPEAT``) instead of being written as a ``HIT``.

Privilege changes are detected at retired instructions only (not at trap slots), against the
last retired instruction. After a restart (enable, ``OVERFLOW``, ``SYNC_END``) no event and no
privilege change is emitted before the restarting ``SYNC_START``, which carries the privilege
itself; an event completed at or before it is discarded. The one exception is a trace-on
point of the filters (:doc:`filter`): when the instruction at which tracing comes on has
another privilege than the last instruction retired before it, a ``PRIV`` record with its
privilege follows its ``SYNC_START`` (the first record after the ``SYNC_START`` message).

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
       index 0) and set ``R := pc``. With data-address trace on (:doc:`dtrace`, not built) a
       ``SYNC_START`` has bit 3 of byte 0 set and 17 bytes: bytes 9..16 the data base.
   * - ``PKT_INST`` (0x2)
     - 1 to 32 bytes of records. (A flush with nothing to send hands the packetizer a
       marker-only message, flagged flush with no payload; it produces no packet.)
   * - ``PKT_OVERFLOW`` (0x3)
     - 2 bytes: number of records dropped, saturating at 65535.

**When a SYNC is emitted.**

* ``SYNC_START`` before the first instruction retired after the encoder is enabled, after an
  ``OVERFLOW`` and after a ``SYNC_END``;
* ``SYNC_START`` at the first traced instruction when tracing comes on by the filters, and
  ``SYNC_END`` with the last traced instruction's pc, after a ``TRACE_OFF``, when it goes off
  (:doc:`filter`, Instruction encoder: trace off and on); the ``SYNC_END`` is a restart like
  that of a flush, so the instructions between are a gap;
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

**Timestamps.** A record's timestamp is that of the cycle of the slot that completes it.
An ``OVERFLOW`` message takes the retirement cycle of the slots its entry is written ahead of
(one cycle before the entry is written, :doc:`ite`, Overflow), so the restart's
``SYNC_START``, which is one of those slots or a later one, is never stamped below it;
flush-only messages take the timestamp of the cycle their entry is written. A message
carries the timestamp of its first record. No message of a source is stamped below the
message before it.

**Decoding.** A decoder keeps ``next_pc`` (possibly unknown), the dictionary and ``R``, and
steps through sequential instructions by the instruction length (4 bytes for the programs the
project's tests run; a decoder for compressed code takes lengths from the program image):

* ``SYNC_START{pc}``: if ``next_pc`` is known, emit ``next_pc`` up to but excluding ``pc``;
  ``next_pc := pc``.
* ``SYNC_END{pc}``: if known, emit ``next_pc`` through ``pc``; ``next_pc`` becomes unknown.
* ``HIT``/``MISS{b, t}``: if known, emit ``next_pc`` through ``b``; ``next_pc := t``.
* ``REPEAT``/``SEQ_REPEAT``: expanded into ``HIT`` records (Repeat folding), each decoded as
  a ``HIT``.
* ``TRAP{epc, h}``: if known, emit ``next_pc`` up to but excluding ``epc``; ``next_pc := h``,
  or unknown when the handler is unknown (``nh = 7``).
* ``OVERFLOW``: ``next_pc`` becomes unknown; dictionary and ``R`` are invalid until the next
  SYNC. A reconstructed sequence therefore has one gap per ``OVERFLOW``.
* ``TRACE_OFF{r}``: nothing changes; the reason says why the ``SYNC_END`` that follows ends
  the traced part. The gap up to the next ``SYNC_START`` holds the untraced instructions.
* ``PRIV{pp}`` right after a ``SYNC_START``: the privilege from the ``SYNC_START``'s
  instruction on, equal to the ``SYNC``'s; it marks that a privilege change turned tracing on.

Bus records
-----------

A bus source (the bus trace encoder of one AXI tap, :doc:`bte`) observes the five AXI4
channels of its tap without driving any of them. It describes the tap's cycles in one of five
**resolution modes** (``bmode_e``), after the reference document "SoC tracer architecture
using AHB bus" (sections on abstraction levels and on the trace modes), adapted to AXI4. The
mode is set by software and changes on the fly (Bus messages, ``PKT_MODE``).

**Signal groups.** Each channel ``c`` in the order AW, W, B, AR, R has:

* protocol control: ``cVALID`` and ``cREADY``;
* access control: the control tuple of AW and AR (ID, length, size, burst, lock, cache, prot,
  QoS), the strobes and ``WLAST`` of W, the ID and response of B, the ID, response and
  ``RLAST`` of R;
* address: ``AWADDR`` and ``ARADDR``;
* data: ``WDATA`` and ``RDATA`` (recorded only while data capture, ``BTE_CTRL.DCAP``, is on).

**Cycles.** The encoder works on *tap cycles*: the values of all channels in one system-clock
cycle as the tap shows them. It applies the channel filters first (:doc:`bte`, registers
``BTE_CHAN_EN`` and ``BTE_ID_FILTER``): a channel that is disabled, or an AW, AR, B or R
channel whose ID does not pass the ID filter, is treated in that cycle as if its ``VALID``
were low. W has no ID in AXI4 and passes the ID filter. The tracker's marks of a filtered
handshake are dropped with it. The address and ``AxPROT`` filters (:doc:`filter`, Bus encoder)
remove, the same way, the channels of transactions that do not pass and the beats and
responses no passed address owns; the ``SYNC`` byte's ``f`` flag says that they are in effect.

**Channel codes.** Every channel has a 2-bit code per cycle:

.. list-table:: Channel codes
   :header-rows: 1

   * - Code
     - Full signal level (F)
     - Bus state level (B)
   * - ``00``
     - ``VALID`` low, ``READY`` low
     - IDLE: ``VALID`` low (whatever ``READY``)
   * - ``01``
     - ``VALID`` low, ``READY`` high
     - not used
   * - ``10``
     - ``VALID`` high, ``READY`` low
     - WAIT: ``VALID`` high, ``READY`` low
   * - ``11``
     - ``VALID`` high, ``READY`` high (handshake)
     - XFER: handshake

At the bus state level a ``READY`` without ``VALID`` is IDLE: an AXI slave may hold
``READY`` high for as long as it likes, and that carries no transfer.

**Recorded cycles.** In each mode some cycles are *recorded*; the others are *unrecorded*.
``prev`` is the five codes of the previous tap cycle, recorded or not; it is all ``00`` at the
cycle of a ``SYNC`` or ``PKT_MODE`` message (see Bus messages).

.. list-table:: Modes
   :header-rows: 1

   * - Mode
     - A cycle is recorded when
     - An unrecorded cycle means
     - Items of a recorded cycle
   * - ``BMODE_FC`` (1): full signal, cycle timing
     - some code has ``VALID`` high, or the codes differ from ``prev``
     - every channel has the code it had in the previous cycle (no ``VALID`` is high)
     - every channel with ``VALID`` high
   * - ``BMODE_FT`` (2): full signal, transaction timing
     - some code is ``11``, or the codes differ from ``prev``
     - every channel has the code it had in the previous cycle, which is not ``11``
     - every channel with ``VALID`` high
   * - ``BMODE_BC`` (3): bus state, cycle timing
     - some code is not IDLE
     - every channel is IDLE
     - every channel in XFER
   * - ``BMODE_BT`` (4): bus state, transaction timing
     - some code is XFER, or the codes differ from ``prev``
     - every channel has the state it had in the previous cycle, which is not XFER
     - every channel in XFER
   * - ``BMODE_MT`` (5): master operation, transaction timing
     - the cycle has an item
     - nothing happened that this mode records
     - see Master operation items

Payload changes while a channel waits (``VALID`` high, ``READY`` low) are a protocol error in
AXI4; ``BMODE_FC`` shows them (the item is repeated every cycle), ``BMODE_FT`` shows the
payload only at the cycles it records.

**Master operation items.** ``BMODE_MT`` records only the transfers of the masters and their
completions, no handshake states:

* ``aw``, ``ar``: an AW or AR handshake (an address item);
* ``w``, ``r``: a W or R handshake, only while data capture is on (a data item);
* ``b``: a B handshake (the write's completion, an orphan response or a pre-enable response;
  a B item);
* ``rc``: an R handshake with ``RLAST``, or an orphan or pre-enable R beat with or without
  ``RLAST`` (the read's completion; an RC item whose response is the tracker's burst response:
  the first non-OKAY beat response of the read, else the last beat's response; for an orphan
  or pre-enable beat, that beat's response; for an untracked read (no tracker entry), its
  ``RLAST`` beat's response).

**Marks.** The outstanding tracker marks, in the cycle of the handshake: an AW or AR handshake
whose direction's table was full (*untracked*: no completion will be matched), and a B or R
beat whose ID matches no outstanding transaction of its direction (*orphan*, a protocol
error). Marks are carried in every mode, in the ``CYC`` record. Three further marks are carried
in an ``XMARK`` record after the cycle's items, written only for a cycle that has one of them
(so a stream with none of these events is byte for byte a release-1 stream):

* *read pre-enable*: the cycle's R beat is a pre-enable response, a response of a read opened
  before the capture was enabled (:doc:`axi_tracker`, Enable during traffic); it has no
  orphan mark and is not an error;
* *write pre-enable*: the cycle's B is a pre-enable response, likewise;
* *write early*: the cycle's B completed its write before the last beat of the write's data
  (a protocol error, :doc:`axi_tracker`, Writes and write data before its address); it is the
  completion of that write.

A mark of a handshake removed by the channel or ID filters is dropped with it (``CYC`` and
``XMARK`` alike); a cycle whose ``XMARK`` bits are all dropped has no ``XMARK`` record.

Record encodings
~~~~~~~~~~~~~~~~

A ``PKT_BUS`` payload is a sequence of records. A recorded cycle is written as, in this
order: an optional ``TIME`` record, a ``CYC`` record, then one item record for each item of
the cycle, in the order AW, W, B, AR, R (and RC in ``BMODE_MT``), then an optional ``XMARK``
record. Item records have no header of their own: the ``CYC`` record says which items follow,
so after the last item a decoder reads a record header again, and the header ``11`` is an
``XMARK`` of the cycle just decoded. The messages of one bus source form one record stream; a
record never spans two messages. A cycle with a pre-enable response or an early write
response is always recorded unless the filters remove that handshake (it has a handshake, or in
``BMODE_MT`` a ``b`` or ``rc`` item).

``TIME`` counts the unrecorded cycles since the previous recorded cycle, or since the cycle of
the last ``SYNC`` or ``PKT_MODE`` message when no cycle has been recorded since; it is omitted
when that count is 0. In cycle-timing modes it is the run length of idle cycles; in
transaction-timing modes it is the cycle delta since the previous recorded cycle, minus one.
The count saturates at 2^30 - 1 (about 2.7 s at 400 MHz); a saturated ``TIME`` means at least
that many cycles, and the packet timestamps bound the gap.

.. list-table:: Bus record encodings
   :header-rows: 1

   * - Record
     - Bytes
     - Layout
   * - ``TIME`` short
     - 1
     - ``00vv_vvvv``: ``v`` unrecorded cycles, 1 to 63.
   * - ``TIME`` long
     - 4
     - ``01vv_vvvv`` then 3 bytes: ``v = b0[5:0] + (b1 << 6) + (b2 << 14) + (b3 << 22)``,
       64 to 2^30 - 1. (The encoder uses the long form only from 64 on.)
   * - ``CYC`` (modes F and B)
     - 2
     - byte 0 ``10aa_wwbb``: codes of AW, W, B; byte 1 ``qqrr_mmmm``: codes of AR (``qq``)
       and R (``rr``), marks ``mmmm``.
   * - ``CYC`` (``BMODE_MT``)
     - 2
     - byte 0 ``10`` then one presence bit each for ``aw``, ``w``, ``b``, ``ar``, ``r``,
       ``rc`` (bit 5 is ``aw``, bit 0 is ``rc``); byte 1 ``0000_mmmm``: marks.
   * - address item (AW, AR)
     - 2 + 5m + n
     - byte 0 ``h000_iiii``: ``h`` = dictionary hit, ``i`` = entry index (0 on a miss);
       byte 1 ``s000_0nnn``: address difference, sign ``s``, ``n`` magnitude bytes (0 to 5);
       on a miss (``m = 1``) the 5-byte control tuple; then ``n`` magnitude bytes.
   * - W item
     - 1 + p + n
     - byte 0 ``slp0_nnnn``: data difference sign ``s``, ``WLAST`` ``l``, ``p`` = a strobe
       byte follows (``WSTRB`` is not 0xFF), ``n`` magnitude bytes (0 to 8; 0 with data
       capture off); then ``WSTRB`` if ``p``; then ``n`` magnitude bytes.
   * - B item
     - 2
     - byte 0 ``0000_00ee``: ``BRESP``; byte 1: ``BID``.
   * - R item
     - 2 + n
     - byte 0 ``slee_nnnn``: data difference sign ``s``, ``RLAST`` ``l``, ``RRESP`` ``ee``,
       ``n`` magnitude bytes (0 to 8; 0 with data capture off); byte 1: ``RID``; then ``n``
       magnitude bytes.
   * - RC item (``BMODE_MT``)
     - 2
     - byte 0 ``0000_00ee``: response of the read (see Master operation items); byte 1:
       ``RID``.
   * - ``XMARK``
     - 1
     - ``110w_wpqe``: ``p`` read pre-enable (the cycle's R beat), ``q`` write pre-enable (the
       cycle's B), ``e`` write early (the cycle's B); ``ww`` data ahead of the cycle's AW
       (only with the ``SYNC`` flag ``f``: 00 none, 01 the first beats of its burst came
       before the AW and are not traced, 10 its whole burst came before it and is not traced,
       11 the write-data order was lost, none of its beats is traced; :doc:`filter`); bit 5
       is 0 (reserved). Written after the cycle's last item only when ``ww``, ``p``, ``q`` or
       ``e`` is not 0; ``q`` and ``e`` are never both 1.

Marks ``mmmm`` = ``{read orphan, write orphan, read untracked, write untracked}`` (bit 3 to
bit 0). An untracked mark belongs to the AW or AR handshake of the cycle, an orphan mark to
its B or R beat.

In the F level an item follows for every channel whose code has ``VALID`` high; in the B level
for every channel in XFER. So in ``BMODE_FC`` a waiting channel repeats its item every cycle
(cheap: a dictionary hit and a zero difference), and a cycle can have up to five items.

**Control tuple** (address item on a miss): 40 bits, little-endian, bits [7:0] ID, [15:8]
length, [18:16] size, [20:19] burst, [21] lock, [25:22] cache, [28:26] prot, [32:29] QoS,
[39:33] zero.

**Control dictionary.** AW and AR each have a dictionary of ``DICT_ENTRIES`` control tuples
with a write index that starts at 0. An address item whose tuple equals a valid entry of its
channel's dictionary is a hit and carries the index. Otherwise it is a miss: the tuple is
written at the write index, which advances by one modulo ``DICT_ENTRIES`` (FIFO replacement);
a hit changes nothing. Items are looked up in stream order, so the second of two consecutive
misses with the same tuple is a hit.

**Differences.** Four fields keep a reference, the last value recorded in that field:
``AWADDR`` (40 bits), ``ARADDR`` (40 bits), ``WDATA`` and ``RDATA`` (64 bits each); all four
are 0 after a ``SYNC``. An item carries the value ``x`` of its field as a difference against
the reference ``r``: ``s = 1`` when ``x < r`` (unsigned), magnitude ``|x - r|`` in ``n``
bytes, little-endian, where ``n`` is the position of the highest nonzero byte of the
magnitude plus one (0 when ``x = r``). A decoder rebuilds ``x = r + mag`` or ``x = r - mag``,
then sets ``r := x``. A data item with data capture off carries no data and leaves the
reference unchanged.

Bus messages
------------

.. list-table:: Messages of a bus source
   :header-rows: 1

   * - Packet type
     - Payload
   * - ``PKT_SYNC`` (0x1)
     - 1 byte ``0000_fooo``: mode ``ooo``; ``f`` the address and ``AxPROT`` filters are in
       effect (:doc:`filter`; 0 in a release-1 stream). Restart point: both dictionaries
       empty (all entries invalid, write index 0), the four difference references 0, ``prev`` all ``00``, the
       ``TIME`` count starts at this cycle.
   * - ``PKT_BUS`` (0x4)
     - 1 to 32 bytes of records. (A flush with nothing to send hands the packetizer a
       marker-only message, flagged flush with no payload; it produces no packet.)
   * - ``PKT_OVERFLOW`` (0x3)
     - 2 bytes: number of records dropped (``TIME``, ``CYC``, item and ``XMARK`` records),
       saturating at 65535.
   * - ``PKT_MODE`` (0x5)
     - 1 byte ``f000_0ooo``: from this cycle on, mode ``ooo``; ``f`` = forced (no cycle
       without a partly delivered data burst came within ``BTE_MODE_BOUND`` cycles). ``prev``
       is all ``00`` and the ``TIME`` count starts at this cycle; dictionaries and references
       are kept.

Every message belongs to one tap cycle, and the messages of one cycle come in this order:
``PKT_OVERFLOW``, ``PKT_SYNC``, the end of a flush (see below), ``PKT_MODE``, then the records
of the cycle in ``PKT_BUS`` messages. A message carries the timestamp of the cycle of its first
record (or its own cycle for ``PKT_SYNC``, ``PKT_OVERFLOW`` and ``PKT_MODE``): the system-domain
timestamp when that cycle's handshakes reach the encoder's decode stage, ``TRK_LAT + 1`` system
cycles after they were on the tap (:doc:`bte`, Pipeline).

**When a SYNC is emitted.**

* when the encoder is enabled (``BTE_CTRL.MODE`` written from ``BMODE_OFF`` to another mode):
  ``SYNC`` with the new mode, no ``PKT_MODE``;
* after every ``PKT_OVERFLOW``, with the current mode;
* on a flush that asks for a SYNC while the mode is not ``BMODE_OFF``, with the current mode;
* when the encoder is disabled (``BTE_CTRL.MODE`` written to ``BMODE_OFF``): ``SYNC`` with mode
  ``BMODE_OFF``, flagged flush: it ends the stream of that enable.

**Mode change.** A write of one enabled mode while another is in effect takes effect at the
first tap cycle, from the cycle after the write (:doc:`bte`, Mode change), that starts with no
read or write data burst partly delivered (the tracker's ``rd_burst_open`` and
``wr_burst_open`` after the previous cycle are both low); addresses and responses may still be
outstanding. When no such cycle comes within ``BTE_MODE_BOUND`` cycles the change is forced.
``PKT_MODE`` marks the cycle; the records of that cycle use the new mode. A ``SYNC`` in the
same cycle carries the old mode and comes before the ``PKT_MODE``. Enabling and disabling take
effect at once (as above) and emit a ``SYNC`` instead.

**Overflow.** The encoder never stalls the tap. A tap cycle whose records do not fit the
encoder's buffer is dropped whole and its records are counted. As soon as the buffer has room
again, the encoder writes ``PKT_OVERFLOW`` with the count, then ``SYNC``, then the records of
that cycle; cycles between are also dropped and counted. A ``PKT_MODE`` of a dropped cycle is
lost (the ``SYNC`` after the overflow carries the mode in effect).

**Flush.** A flush request (from the funnel, or ``BTE_FLUSH``) belongs to one tap cycle; the
records of earlier cycles are before it. The last message of the flush is flagged flush: the
``SYNC`` of that cycle if there is one, else its ``PKT_OVERFLOW`` if there is one, else the open
``PKT_BUS`` message, closed there, else a marker-only message. A flush asks for a SYNC only
while the mode is enabled; a flush while the encoder is disabled sends the marker only. A
flush that would fall in a dropped cycle waits for the ``PKT_OVERFLOW`` and ``SYNC`` that end
the overflow and flags that ``SYNC``.

Decoding bus records
~~~~~~~~~~~~~~~~~~~~

A decoder keeps, per bus source, the mode, the two dictionaries, the four references, ``prev``
and a cycle position. It ignores ``PKT_BUS`` until the first ``SYNC``; at a ``PKT_OVERFLOW``
it knows that cycles are missing and waits for the ``SYNC`` after it.

* ``SYNC`` and ``PKT_MODE`` set the mode, clear ``prev`` (and, for ``SYNC``, the dictionaries and
  references) and set the cycle position to that cycle, cycle 0.
* A ``TIME`` record of ``v`` advances the position by ``v`` unrecorded cycles, each with the
  meaning the mode gives it (Modes table); a ``CYC`` record without a ``TIME`` before it is the
  cycle right after the previous recorded cycle (or the marker's cycle itself when it is the
  first record after the marker). The ``CYC`` record then gives the cycle's codes (or items) and
  marks; the item records follow.
* The timestamps of the packets relate the cycles to the other sources.

**Channel activity** (F and B levels): every cycle's codes are known, so a decoder rebuilds
each channel's handshake timeline: wait states, back-pressure and, at the F level, ready
without valid. In cycle-timing modes each recorded cycle has its own record; in
transaction-timing modes the unrecorded cycles repeat the codes before them.

**Transactions** (all modes): an AW item at a handshake opens a write with its ID, address and
control tuple; W items attach to writes in AW order (AXI4 write data order; write data may
come before its address); the B item with its ID completes the oldest open write of that ID.
After a restart (``SYNC`` after ``PKT_OVERFLOW``) a B may belong to a write opened before the
restart, which the decoder never saw: when the oldest open write of the B's ID has had some of
its data beats but not its last one, and every W transfer since its address is recorded (all
modes but ``BMODE_MT`` without data capture), the B is that earlier write's (AXI4 gives a write
response only after the write's last data beat), and the open write stays open in the
write-data order. (A write with no data beat seen may have had its data before its address,
inside the gap; its B is taken as its own.)
An AR item opens a read; R items with ``RID`` attach to the oldest open read of that ID, and
the beat with ``RLAST`` (or the RC item in ``BMODE_MT``) completes it. Completion of different
IDs in any order is therefore decodable. A write or read marked untracked has no tracker
entry, but the decoder still sees its completion by ID. An orphan B or R has no open
transaction. A B or R marked pre-enable (``XMARK``) belongs to a transaction opened before the
capture's enable, which the stream never showed: it completes and changes no open transaction
(like an orphan, but not an error). A B marked write early completes the oldest open write of
its ID as any B does, and that write's remaining W beats, up to its ``WLAST``, still follow
in the write-data order; after a restart, such a B is the open write's own (the rule above for a
B after a restart does not apply to it).

With the ``SYNC`` flag ``f`` set (address or ``AxPROT`` filters in effect, :doc:`filter`)
every W, B and R item belongs to an address item earlier in the stream (the same cycle for W),
unless the channel or ID filters removed that address item, and these rules change: an
address item marked untracked opens no transaction (none of its beats or its response is
written); an AW item with ``XMARK`` ``ww = 10`` or ``11`` takes no W item, one with
``ww = 01`` takes the rest of its burst; at a ``PKT_OVERFLOW`` the decoder drops every open
transaction (the rule above for a B after a restart is not used); no orphan and no pre-enable
response is written. In the F and B levels the handshake items are those of
code ``11``; items of a code ``10`` (F only) are the payload of a waiting channel, not a
transfer.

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
     - instruction: as above; bus: 1 byte, current mode and filter flag; system: 1 byte,
       trigger-unit state (System records)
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
     - bus records (see Bus records)
   * - ``PKT_MODE``
     - 0x5
     - bus
     - 1 byte ``{forced, 0000, mode[2:0]}`` (see Bus messages)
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
   * - ``PKT_PROHIBITED``
     - 0xA
     - all
     - 1 byte, reason (Prohibited intervals)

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

Prohibited intervals
--------------------

While the SoC's non-invasive debug enable is low in a source's domain, the source writes one
``PKT_PROHIBITED`` packet and then nothing until the enable returns (:doc:`auth`,
Non-invasive debug disabled). Payload, 1 byte:

.. list-table::
   :header-rows: 1

   * - Byte
     - Value
   * - 0
     - reason: ``0x01`` non-invasive debug disabled (``auth_niden_i``); other values reserved

Everything the source observed from the first cycle in which its domain saw the enable low
until its next ``PKT_SYNC`` is absent, and nothing is counted for it (no ``OVERFLOW`` follows).
The packet comes after every packet of events before that cycle, including the ``SYNC_END`` of
an instruction source and the ``SYNC`` with mode ``BMODE_OFF`` of a bus source that end the
traced part. Its timestamp is the later of that cycle's and that of the last message before it
on the source's link (its last packet, or a flush that wrote no packet), compared modulo 2^48
(the difference read as a signed 48-bit number), so that the source's timestamps never
decrease: a bus source whose overflow is open at that cycle closes it at its restart cycle,
after it, and stamps the ``OVERFLOW`` and the ``SYNC`` with mode ``BMODE_OFF`` with the restart
cycle, and ``PKT_PROHIBITED`` then carries that same timestamp. A decoder treats it as the end
of the source's synchronization: an instruction decoder's ``next_pc`` becomes unknown (no pc is
emitted for the interval), a bus decoder drops its open transactions' expectations, and every
decoder ignores the source's packets until its next ``PKT_SYNC`` (which starts the stream
again: ``SYNC_START`` with the full pc, or a bus or system ``SYNC``, all with the full
timestamp).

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
granted again with no flush marker, padding or sync frame in between. Since a packet header byte 0
is in 0x10 to 0xEF, the byte after a packet is unambiguous: another packet header of the same
source, or a chunk-boundary byte.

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
