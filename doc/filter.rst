Trace filtering
===============

Release 2 lets software choose what is traced: per core, by instruction address, privilege
level, start and stop addresses and the trigger sequencer's state; per tap, by transaction
address and ``AxPROT``. This page specifies the filters of the instruction trace encoder
(:doc:`ite`) and of the bus trace encoder (:doc:`bte`): the conditions, the records they add
to the stream (:doc:`stream`), where the compares sit in the pipelines, and the registers
(:doc:`registers`, frames 16 + i and 20 + j). It is the specification from which the RTL, the
reference model and the tests are written; what is built and what was run on it is under
What was run, what is not yet covered in :doc:`known_issues`.

Every register of the filters resets to a value that keeps the filter out of effect, so an
encoder whose new registers stay at reset writes the records and messages of release 1 (the
instruction encoder one core cycle later, Instruction encoder: pipeline). The
filters are separate from the non-invasive gate (:doc:`auth`, Non-invasive debug disabled):
the gate decides whether a source may write anything at all and acts on the source link; the
filters decide, inside an encoder that may trace, which instructions and transactions it
traces. While the gate is closed the encoder behaves as disabled and its filter state is
initialized again when the gate opens (Enable below). Filtering changes nothing that the
performance monitors and the trigger comparators see (Monitors and comparators).

.. contents::
   :local:

Instruction encoder: conditions
-------------------------------

Every valid slot of the retirement ingress (:doc:`stream`, Retirement ingress) is evaluated
against four conditions. Its **address** is its ``pc``: the instruction's address for a
retired instruction, the epc for a trap slot. Its **privilege** is its ``priv``.

**Address ranges.** Four ranges ``r`` = 0 to 3, each with 64-bit inclusive bounds
``LO_r <= address <= HI_r``, an enable ``EN_r`` and a kind (include or exclude, ``EXCL_r``).
A range with ``LO_r > HI_r`` contains no address. The range condition holds for an address
when

* it is in at least one enabled include range, if any include range is enabled, and
* it is in no enabled exclude range.

With no range enabled the condition always holds.

**Privilege.** A 3-bit mask: bit 0 traces privilege 0 (U), bit 1 privilege 1 (S), bit 2
privilege 3 (M). The reserved encoding 2 is taken as M: it passes when bit 2 is set. (A
conforming core never reports it; taking it as the most privileged level means that excluding
M never lets an unknown level through, and the reset mask 0b111 traces it as release 1 did.)
Mask 0b000 traces nothing.

**Start and stop points.** Two 64-bit addresses ``START`` and ``STOP``, each with an enable.
They act on retired instructions only (a trap slot's epc is the address of an instruction that
did not retire, or has not yet). They drive one bit of state, the **start/stop state**
``ss``:

* a retired instruction at ``START`` (``START_EN`` set) sets ``ss`` before it is evaluated, so
  that instruction is the first one the state admits;
* a retired instruction at ``STOP`` (``STOP_EN`` set) clears ``ss`` after it is evaluated, so
  that instruction is the last one the state admits;
* one instruction at both (``START == STOP``, both enabled) is admitted, and ``ss`` is 0 after
  it, whatever it was before;
* at every enable (Enable below) ``ss`` is 1 when ``START_EN`` is 0 and 0 when it is 1: with a
  start point, tracing waits for it; with a stop point only, tracing starts at once and ends
  at the stop.

``ss`` follows every retired instruction, whether or not the other conditions hold, and also
while the encoder drops cycles in an overflow. With both enables clear ``ss`` is always 1.

**Sequencer state.** A 4-bit mask, one bit per state of the trigger sequencer (:doc:`trig`,
Sequencer): the condition holds when the bit of the current state is set. The state is the
2-bit ``state[1:0]`` of the trigger unit, as it reaches the core domain through the crossing
below; the armed and triggered flags are not used. It is the same for every slot of a cycle.
Mask 0xF (reset) always holds.

Which slots are traced
~~~~~~~~~~~~~~~~~~~~~~

Let ``cond`` of a slot be range condition AND privilege condition AND sequencer condition.
Stage 1 keeps a **trace state** ``on`` (the slot before was traced) and walks the valid slots
of a cycle in order, slot 0 first:

* a retired instruction is **traced** when ``cond`` holds and ``ss`` (after its own start
  point, before its own stop point) is 1;
* a trap slot is traced when ``on`` is 1 and ``cond`` holds. A trap slot never turns tracing
  on and does not change ``ss``;
* ``on`` then takes the slot's traced value, except after a traced instruction at the stop
  point, where it becomes 0 (that slot is the stop point, below).

Everything the stream says about a slot is written only for traced slots: an event (a
discontinuity or a trap) is recorded when the slot that starts it and the slot that completes
it are both traced, and a privilege change when the instruction at which it is detected is
traced. So every address the instruction stream carries (branch, target, epc, handler, SYNC
pc) is the address of a traced slot. Stage 1 keeps pairing discontinuities with their targets
and tracking the privilege of the last retired instruction in every slot, traced or not, as
it does while dropping. The periodic-SYNC count (``ITE_SYNC_PERIOD``) counts the events and
privilege changes of traced slots only.

Instruction encoder: trace off and on
-------------------------------------

Off points
~~~~~~~~~~

Tracing goes off at one of two kinds of **off point**:

* the **stop point**: a traced retired instruction at ``STOP`` (``STOP_EN`` set). Its own
  records are written, then the off records below, in the same buffer entry;
* a **failing slot**: a slot that is not traced while ``on`` is 1 (a retired instruction or a
  trap slot whose ``cond`` fails). The off records are written in that slot's buffer entry;
  the slot itself is not traced.

At an off point the encoder writes, in this order:

1. for a failing slot, when a trap is pending (the last traced slot was a trap slot: its
   handler is the failing slot, which is not traced), the ``TRAP`` record with the handler
   unknown (``nh = 7``), as a flush does; a pending discontinuity (the last traced instruction
   branched to the failing slot) is discarded, since the ``SYNC_END`` below covers its branch.
   At a stop point nothing is pending: the stop instruction completed any pending event, and
   its own discontinuity, if any, is covered by the ``SYNC_END``;
2. ``TRACE_OFF`` with the reason (below), the last record of the open ``PKT_INST`` message;
3. ``SYNC_END`` with the full pc of the last traced retired instruction (at a stop point, the
   stop instruction's pc), exactly as the ``SYNC_END`` of a flush: it clears the dictionary
   and ``R`` and is a restart.

The off records take the timestamp of the off point's cycle (the cycle of its slot, whose
entry carries them).

So a decoder keeps the rules it has for a flush: after ``SYNC_END`` its ``next_pc`` is unknown
until the next ``SYNC_START``, and the instructions between are a gap. The off records are
written only when a ``SYNC_START`` was written since the last restart (enable, ``OVERFLOW``,
``SYNC_END``), the condition of a flush's ``SYNC_END``; otherwise the decoder is not
synchronized and nothing is written (``on`` still becomes 0).

**Reason** (``TRACE_OFF`` byte ``1110_01rr``, ``off_reason_e`` in ``idl_pkg``): at a stop
point ``OFF_STOP`` (1). At a failing slot the first condition that fails, in the order
privilege (``OFF_PRIV``, 2), range (``OFF_RANGE``, 0), sequencer state (``OFF_SEQ``, 3). The
start/stop state cannot fail at a failing slot (``ss`` only falls at a stop point, which is
its own off point), and the start and stop registers do not change while the encoder is
enabled. The order puts first the condition that a decoder can check itself from the records
it already has (the privilege from the ``SYNC`` and ``PRIV`` records), then the one it can
check from the program image and its own configuration, then the one that depends on another
unit.

On points
~~~~~~~~~

Tracing comes on at a traced retired instruction while ``on`` is 0 (an **on point**). Since
an off point, an enable and an ``OVERFLOW`` each leave the restart flag set, the on point is
always a ``SYNC_START`` point: its entry carries the ``SYNC_START`` with the full address of
the first traced instruction and its privilege; the event that instruction completes is
discarded (restart rule), so no untraced address appears.

**Privilege change at an on point.** When the on point's privilege differs from that of the
last retired instruction before it (traced or not, since the enable), a ``PRIV`` record with the
on point's privilege follows the ``SYNC_START``: it is the first record of the ``PKT_INST``
message after the ``SYNC_START`` message, and in the on point's buffer entry it comes after the
``SYNC_START``. Its meaning is unchanged, "the privilege level is ``pp`` from the next
instruction on": after a ``SYNC_START`` the next instruction is the one at its pc. Its ``pp``
equals the ``SYNC_START``'s, so a decoder loses nothing if it ignores it; it marks that a
privilege change turned tracing on (a return from an excluded level, a trap into an included
one). No ``PRIV`` follows a ``SYNC_START`` that is not an on point (enable with tracing on from
the first instruction, ``OVERFLOW``, periodic), as in release 1, and none follows the on point
at the first retired instruction after an enable (no instruction before it was seen). The
``PRIV`` at an on point is not counted as an event for ``ITE_SYNC_PERIOD``: the count is 0 after
the on point, as after every ``SYNC_START``.

Cases
~~~~~

.. list-table:: Start and stop points, one instruction and two slots of one cycle
   :header-rows: 1

   * - Case (other conditions hold)
     - Records
   * - ``START == STOP`` at instruction ``a``, ``ss`` 0 before
     - entry of ``a``: ``SYNC_START{a}``, [``PRIV``], ``TRACE_OFF(STOP)``, ``SYNC_END{a}``:
       exactly ``a`` is traced, ``ss`` 0 after
   * - ``START == STOP`` at ``a``, tracing on before
     - entry of ``a``: its event, [``PRIV``], [periodic ``SYNC_START``], ``TRACE_OFF(STOP)``,
       ``SYNC_END{a}``
   * - slot 0 at ``START``, slot 1 at ``STOP``, ``ss`` 0 before
     - slot 0: ``SYNC_START{pc0}``; slot 1: its event, ``TRACE_OFF(STOP)``, ``SYNC_END{pc1}``
   * - slot 0 at ``STOP``, slot 1 at ``START``, tracing on before
     - slot 0: its event, ``TRACE_OFF(STOP)``, ``SYNC_END{pc0}``; slot 1:
       ``SYNC_START{pc1}``, [``PRIV``]: an off/on pair with no instruction between
   * - slot 0 at ``STOP``, slot 1 at ``START``, ``ss`` 0 before
     - slot 0 is not traced (``ss`` 0), ``STOP`` changes nothing; slot 1:
       ``SYNC_START{pc1}``
   * - slot 0 fails ``cond``, slot 1 traced, tracing on before
     - slot 0 (failing slot): [``TRAP`` ``nh = 7``], ``TRACE_OFF(reason)``,
       ``SYNC_END{last traced}``; slot 1: ``SYNC_START{pc1}``, [``PRIV``]

[``PRIV``] is written when the privilege changes at that slot; the on point's ``PRIV``
follows its ``SYNC_START``, an ordinary privilege change comes after the slot's event and
before a periodic ``SYNC_START`` (:doc:`stream`, Instruction records).

**Trap into M with M excluded.** Core in U (traced), exception at epc ``e``: the trap slot
(privilege U, the level before the trap, epc ``e`` in range) is traced and its trap is
pending; the handler's first instruction (M) fails the privilege condition: ``TRAP{e, cause,
nh = 7}``, ``TRACE_OFF(PRIV)``, ``SYNC_END{last traced instruction}``. The handler runs
untraced; its ``mret`` to U is a discontinuity whose branch is not traced; the instruction it
returns to is an on point: ``SYNC_START{pc}`` then ``PRIV(U)`` (the ``mret`` was retired in
M). The handler address never appears in the stream.

**Trap from an excluded region into a traced handler.** The trap slot is not traced (tracing
is off); the handler's first instruction is an on point, and the trap it completes is
discarded by the restart rule: the stream shows ``SYNC_START{handler}`` (and ``PRIV`` when the
level changed), not the epc or the cause, since the epc is an untraced address.

Enable, overflow, flush and disable
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

**Enable.** At every rise of the encoder's effective enable (``ITE_CTRL.EN`` rising, a
re-enable that waited for a disable's flush, the end of a prohibited interval) the first
cycle of slots restarts as today (:doc:`ite`, Enable), and in addition ``on`` is 0, ``ss`` is
``!START_EN`` and no previous retired instruction is known. The first traced instruction gets
the ``SYNC_START`` of the enable; no off records are written before it.

**Overflow during an off period.** While tracing is off, slots write no entries, so an off
period never drops anything by itself; the cycles that write entries are the off points, the
on points and flush entries. The overflow rules of :doc:`ite` (Overflow) apply unchanged to
them: a cycle whose entries do not all fit drops them all; an off point or an on point met
while dropping is dropped with its entry (an off point met while dropping sets the restart
flag like a written one); ``on``, ``ss``, pairing and privilege tracking go on.
``TRACE_OFF``, the SYNC points and the ``PRIV`` after an on point's ``SYNC_START`` are not
counted as dropped events; the events of traced slots are, as before. The overflow closes in the
first cycle with ``RETIRE_WIDTH + 1`` free entries, also in an off period (the buffer drains
while nothing is written): the ``OVERFLOW`` marker is written and the restart flag set, and the
next traced retired instruction gets the ``SYNC_START``. A ``PRIV`` follows it when that
instruction is an on point (``on`` was 0) with a privilege change. A decoder sees ``OVERFLOW``
and then, possibly much later, that ``SYNC_START``: one gap, as for every ``OVERFLOW``.

**Flush during an off period.** The off records ended with a ``SYNC_END`` (a restart) and no
``SYNC_START`` has been written since, so a flush with SYNC writes no ``SYNC_END`` (the rule
of :doc:`ite`, Flush): the open message closes with the flush flag, or a marker-only message
is sent. A flush while tracing is on ends with ``SYNC_END{last traced retired instruction}``:
while ``on`` is 1 the last retired instruction is the last traced one, so the flush entry's pc
is unchanged from release 1 in every case where it writes a ``SYNC_END``. A flush entry and an
off or on point in the same cycle: the flush entry is behind the cycle's slot entries, as
today, and asks for ``SYNC_END`` only if the cycle leaves a ``SYNC_START`` since the last
restart.

**Disable during an off period.** The flush of the disable is a flush as above: marker only.
The next enable initializes ``on`` and ``ss`` again. A disable while tracing is on ends with
its ``SYNC_END`` as today, without ``TRACE_OFF`` (the stream ends by the disable, not by a
filter).

**Prohibited interval.** When the non-invasive gate closes, the encoder behaves as disabled
(:doc:`auth`): the flush of a disable, no ``TRACE_OFF``. When it opens, the encoder starts as
at an enable, so a start point is waited for again.

Compression state across an off period
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``SYNC_END`` of an off point and the ``SYNC_START`` of the on point each clear the
dictionary and load ``R`` (stage 3), and each closes the open message first (stage 4), which
writes the open run and clears the repeat history (:doc:`stream`, Repeat folding). No
dictionary entry, reference or run spans an off period, and a decoder's state after the on
point is that of any ``SYNC_START``.

Instruction encoder: pipeline
-----------------------------

The compares must not lengthen stage 1's slot chain, which is the longest path of the unit
(:doc:`ite`, Timing). They get a stage of their own between the ingress register and stage 1,
on the ungated ``clk_i``::

  retire slots --> [ingress reg] --compare--> [condition reg] --stage 1--> record buffer --> ...

**Compare stage** (``idl_ite_fcmp``, new, ungated): for each slot of the ingress register, in
parallel,

* the eight 64-bit magnitude compares ``pc >= LO_r`` and ``pc <= HI_r`` (``r`` = 0 to 3), and
  the range condition from them and the enables;
* the two 64-bit equalities with ``START`` and ``STOP``, gated by their enables and by the
  slot being a retired instruction;
* the privilege condition (the mask bit selected by ``priv``);
* the sequencer condition (the mask bit selected by the core-domain state ``seq_q``, one for
  the cycle);
* ``cond`` and the failing reason in priority order.

The **condition register** holds the slots of the ingress register with, per slot, ``cond``,
the 2-bit reason, the start hit and the stop hit, and the registered ``EN``. Stage 1 works on
it exactly as it worked on the ingress register, with these one-bit inputs added to the slot
chain: ``ss`` and ``on`` go through the slots as two more bits of chain state, each a two-level
function of the slot's registered hits and ``cond``; the off and on decisions select which
records a slot's entry carries. No compare, no wide arithmetic and no filter register field
is in stage 1.

**Latency.** One core cycle more for every record: a slot sampled into the ingress register at
edge 0 is in the condition register at edge 1, in the buffer at edge 2, in stage 2 at edge 3,
in stage 3 at edge 4, in the stage-4 register at edge 5; a SYNC or OVERFLOW message is on
``msg`` after edge 6. Every flush request (a ``flush.req`` pulse, the registered request of an
``ITE_FLUSH`` write, the request of a write that clears ``EN``) is delayed by one flop
alongside the condition register, so stage 1 takes it behind the same slots as in release 1:
the disable's flush stays behind the slots sampled in the write's cycle, the last ones
traced. ``flush.done`` and ``ITE_FLUSH[0]`` falling come one cycle later; the delayed requests
count as arriving requests in the clock-gate enable (:doc:`ite`, Clock gating). Throughput is
unchanged: both new stages take ``RETIRE_WIDTH`` slots every cycle, and the core is never
stalled.

So with the filter registers at reset stage 1 sees the slots and flush requests of release 1
one cycle later, in the same order, and writes the same entries with the same timestamps. The
only difference is the added cycle of latency, which can move an overflow point by a cycle
against back-pressure from outside the encoder (the packetizer and the funnel shared with
other sources); the release-1 figures of ``top_kernels_m`` and ``top_overflow_m`` are to be
measured again on the RTL.

**Timing** (logic-depth estimate with the tool notes' 1.1 ns for a 32-bit add; to be measured
with ``make synth-unit UNIT=ite`` once the RTL exists): a 64-bit magnitude compare is a
64-bit carry chain, about 1.3 ns; the range combination, the mask selects and the reason
priority add about three gate levels after it, about 1.6 ns in all against the 2.22 ns period.
Each ``pc`` bit of the ingress register drives ten compares, which needs buffering. The
compare stage costs 16 magnitude and 4 equality compares at ``RETIRE_WIDTH`` 2; the condition
register holds per slot its 78 bits and 5 condition bits, plus ``EN`` and the 48-bit
timestamp of the slots' cycle (delayed with them, so that a record keeps the timestamp of its
retirement cycle): 215 flops at ``RETIRE_WIDTH`` 2.

**Buffer entries.** Each slot writes at most one entry, whatever it carries: the records of a
traced slot, the off records of a failing slot (which is not traced), or both the records of
the stop instruction and its off records. An off/on pair in one cycle therefore needs two
entries, one per slot (slot 0 the failing slot or the stop point, slot 1 the on point), and a
cycle still writes at most ``RETIRE_WIDTH`` slot entries and one ``OVERFLOW`` marker or flush
entry: at most ``RETIRE_WIDTH + 1``, as in release 1, so ``DEPTH`` and the overflow exit rule
are unchanged. An entry offers up to five records (release 1: three): at a traced slot its
event, ``PRIV``, ``SYNC_START``, and at a stop point ``TRACE_OFF``, ``SYNC_END``; at an on
point ``SYNC_START``, ``PRIV``, and at a stop point ``TRACE_OFF``, ``SYNC_END``; at a failing
slot ``TRAP`` (``nh = 7``), ``TRACE_OFF``, ``SYNC_END``. Two address fields still suffice: an
event uses both (branch and target, or epc and handler), and the SYNC pcs of a traced slot are
its own pc, which is the event's target field; a failing slot's entry holds the trap's epc and
the last traced pc. One privilege field suffices too (a failing slot's entry holds the
privilege of the last traced instruction, for its ``SYNC_END``). The entry gains the flags of
``TRACE_OFF``, ``SYNC_END``, the on point's ``PRIV`` and the 2-bit reason. The flush-wait
bound of ``idl_ite_chk`` becomes ``3 * (5 * RETIRE_WIDTH + 8)`` cycles by the same count
(entries of up to five records), still within ``16 * (RETIRE_WIDTH + 2)``.

**Stage 3 and 4.** ``TRACE_OFF`` is a one-byte record packed like ``PRIV``; in stage 4 it
takes the path of a non-``HIT`` record (the open run written first, the history emptied). The
``SYNC_END`` of an off point takes the path of a flush's ``SYNC_END`` (close the open message,
then the SYNC message) but is not flagged flush and completes no flush.

Sequencer state crossing
~~~~~~~~~~~~~~~~~~~~~~~~

The trigger unit's ``state_o[1:0]`` (system domain, 400 MHz) reaches each core domain through
one ``idl_cdc_req_ack`` (:doc:`common_cells`) per core, ``REQ_W`` 2, ``RSP_W`` 1 (unused, 0):

* system side (``idl_ite_seqx``, in the system domain next to the trigger unit): a register
  ``sent_q`` (reset 0, the sequencer's reset state). In every system cycle in which the cell is
  not busy and ``state_o[1:0] != sent_q``, it pulses ``src_req_i`` with ``state_o[1:0]`` and
  loads ``sent_q`` with it;
* core side: ``dst_rsp_i = dst_req_o``; the register ``seq_q`` (reset 0) loads
  ``dst_req_data_o`` at ``dst_req_o``. The compare stage reads ``seq_q``.

The request payload is held stable by the handshake from the source register, so ``seq_q``
only ever takes a value that ``state_o[1:0]`` held: no bit-mixed value and no value that the
sequencer did not hold. A state held for less than one handshake (about 4 core plus 6 system
cycles) may be skipped; the core domain then sees the later state. **Latency** (counted from
the cell's description, not measured): with the cell idle, a state on ``state_o`` after system
edge ``e`` starts a transfer at edge ``e + 1``, and ``seq_q`` holds it 3 core edges later (plus
the phase, below one core cycle). With a transfer in flight it waits for the cell to become
free: at most about 7 core plus 7 system cycles in all, 33 ns. The slots sampled into the
ingress register at the edge at which ``seq_q`` takes the new state, and all later slots, are
compared with it. A core clock stopped mid-handshake completes it when it returns (the cell
has no time-out). Both sides are reset by the subsystem reset, as every crossing.

An ``OFF_SEQ`` point, or an on point caused by a sequencer change, therefore follows the
change (and the system source's ``PKT_SEQ`` of it) by this latency plus the compare stage; a
decoder that correlates them uses the packet timestamps, not an exact cycle.

Register writes while tracing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* **Quasi-static** (written only while ``ITE_CTRL.EN`` reads 0; a write while it reads 1
  answers ``PSLVERR`` and changes nothing): the range bounds, ``START`` and ``STOP``, and
  ``ITE_SS_CTRL``. A 64-bit bound is two 32-bit writes, and ``ss`` is defined only from an
  enable, so none of them can change under a running trace.
* **Live** (``ITE_FILT_CTRL``: the range enables and kinds, the privilege mask, the
  sequencer mask): one 32-bit register, written whole or by bytes as any register. The compare
  stage reads the fields directly: slots sampled into the ingress register at the edge that
  accepts the write, and later, are compared with the new value; the write may cause an off
  or on point like any change of the conditions, with the records above.

Instruction encoder: invariants for the checkers
------------------------------------------------

Replaying the entries written, ``idl_ite_filter_chk`` can check, in addition to the release-1
list (:doc:`ite`, Checkers): every ``TRACE_OFF`` directly followed by a ``SYNC_END`` in the
same entry; no ``TRACE_OFF`` without a ``SYNC_START`` since the last restart; a ``PRIV``
after a ``SYNC_START`` only in the entry of that ``SYNC_START`` and only when the previous
retired instruction's privilege differs; no event and no ordinary ``PRIV`` in an entry whose
slot is not traced; a ``TRAP`` with ``nh = 7`` only in a flush entry or a failing slot's
entry; ``on`` 0 between an off point and the next on point and no entry written for a slot
in between; the reason of a failing slot equal to the first failing condition in priority
order. With the filter registers at reset, the entries are those of release 1 (no off point
can occur).

Bus encoder: conditions
-----------------------

Per tap, two address ranges ``r`` = 0 and 1 with 40-bit (``AXI_ADDR_W``) inclusive bounds
``LO_r <= AxADDR <= HI_r``, each with an include or exclude kind and two enables, one for AW and
one for AR, and an ``AxPROT`` filter: a 3-bit value and a 3-bit care mask over ``AxPROT[0]``
privileged, ``AxPROT[1]`` non-secure, ``AxPROT[2]`` instruction. The address compared is the
burst's start address ``AxADDR`` of the AW or AR payload. A transaction **passes** when

* the range condition holds for ``AxADDR`` over the ranges enabled for its channel (the rule
  of the instruction encoder: in at least one enabled include range if any is enabled, and in
  no enabled exclude range), and
* ``((AxPROT ^ VALUE) & CARE) == 0``.

The filter is **in effect** when some range is enabled for AW or AR or ``CARE`` is not 0. With
the filter not in effect (reset) nothing below applies and the encoder is the release-1
encoder.

Bus encoder: what is removed
----------------------------

With the filter in effect the encoder treats, in each tap cycle, a channel whose content is
removed as if its ``VALID`` were low (the rule of the channel and ID filters, :doc:`stream`,
Cycles): its code keeps ``READY`` (``00`` or ``01`` at the F level, IDLE at the B level), it
has no item, and its marks are dropped with it. The codes, ``prev``, the recorded-cycle
decision and ``TIME`` are formed from the codes after removal. Per channel, in every cycle in
which its ``VALID`` is high at the capture output (handshake or wait):

* **AW, AR**: removed when the transaction does not pass. The AW or AR payload is stable while
  it waits (AXI4), so every wait cycle and the handshake get the same decision.
* **R, B**: kept only when the tracker attributes the beat or response to a **tracked**
  transaction whose **pass bit** is set (below). A beat of an untracked transaction, an orphan,
  a pre-enable response, and the beats of a transaction that did not pass are removed.
* **W**: kept only when the write-data order (below) gives the beat an owner AW whose pass bit
  is set. A beat ahead of its AW is removed.

**Pass bits.** E0 keeps one pass bit per tracker entry and direction (``MAX_OUTSTANDING`` each)
and one per AW in the write-data order. At the E0 cycle of an AW or AR handshake decoded in an
enabled mode, the new transaction's bit is 1 when it passes and is tracked (the tracker's
``*_start_tracked``), else 0: for reads and for B the bit of the entry that the tracker
allocates, cleared when the entry is freed (its done event); for W the bit pushed into the
write-data order (below), popped at the burst's ``WLAST``. The channel and ID filters do not
enter the pass bit: they still act on each channel separately, after the address filter, as in
release 1. Hence the rule that makes the stream free of orphans: **the address filter keeps a W,
B or R item only when the address item of its transaction was written earlier in the stream**
(or in the same cycle for W, whose item follows the AW item in the cycle's order), unless the
user's channel or ID filters removed that address item. A response never comes in the cycle of
its own address handshake (:doc:`axi_tracker`), so the pass bit set at one E0 cycle is read by a
later one.

**Untracked transactions.** The tracker keeps no entry for them, so their responses cannot
carry a pass bit: with the filter in effect an untracked AW or AR is written when it passes
(with its untracked mark, as before), but its pass bit is 0, so none of its W, B or R beats
is written. The ``SYNC`` byte's ``f`` flag tells the decoder (Stream changes).

**Pre-enable responses and orphans** are removed whenever the filter is in effect: no address
item owns them. The tracker's counters and ``BTE_STATUS[4]`` still count them, whatever the
filters (:doc:`bte`, Registers).

**Early write response** (``wr_done_early``): the B belongs to a tracked entry and is written
when the entry's pass bit is set, with its ``e`` mark. The write's remaining W beats keep
their owner in the write-data order until its ``WLAST`` (the order's bit is not cleared by
the B), so they follow in the stream as the decoding rule for an early response expects.

Write data before its address
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

AXI4 W beats carry no ID and may come before their AW, by any number of beats and bursts. E0
keeps its own **write-data order**, in the tap cycles it decodes:

* a FIFO of one pass bit per AW that waits for its data burst, in AW order, 256 entries;
* ``w_ahead`` (8 bits, saturating): data bursts that ended (``WLAST``) with no AW waiting;
* ``w_prog``: a data burst is in progress whose beats so far had no AW waiting;
* ``w_lost``: the order was lost (a push into the full FIFO, or a burst ending with no AW
  waiting while ``w_ahead`` is 255).

In each cycle E0 takes the AW handshake first, then the W beat (the order of the cycle's
items):

* AW handshake: with ``w_ahead`` > 0 the AW's whole burst came before it: ``w_ahead``
  decrements and nothing is pushed; otherwise its pass bit is pushed (and ``w_prog`` clears).
  The AW's **data-ahead field** ``ww`` records which case it was: ``10`` whole burst before
  the AW, ``01`` part of the burst before it (``w_prog`` was set), ``00`` none, ``11`` order
  lost;
* W beat (``WVALID`` high): with the FIFO not empty its owner is the FIFO head (kept when the
  head bit is set); with the FIFO empty it has no owner and is removed; a ``WLAST`` handshake
  pops the head, or, with the FIFO empty, increments ``w_ahead`` and clears ``w_prog``; a
  handshake without ``WLAST`` and the FIFO empty sets ``w_prog``.

So in the cycle-timing modes ``BMODE_FC`` and ``BMODE_BC``, which describe every cycle, a W
beat that arrives before its AW is shown as a W channel with ``VALID`` low (code ``00`` or
``01`` in FC, IDLE in BC), with no item; the cycle is recorded or not by the mode's rule on
those codes. When the AW arrives and passes, its item is written with the ``XMARK`` data-ahead
field (``01`` or ``10``), and the beats of its burst that follow the AW are written as usual;
when it does not pass, nothing of the write is written. No W item can precede the AW item it
belongs to, so no orphan W appears. The cost is that, with the filter in effect, the data
beats that a slave takes before the address are not traced; the field says so. The
transaction-timing modes behave the same (the removed beats are not handshakes of the
codes). In ``BMODE_MT`` the removed beat has no ``w`` item.

While ``w_lost`` is set every W beat is removed and every AW gets ``ww = 11``; it clears at
the next enable. (The tracker's own counts saturate at 255 too; 256 AWs ahead of their data is
far beyond any AXI4 slave's acceptance.)

**Enable during traffic.** The write-data order is loaded at the E0 cycle that enables the
encoder (the cycle of the ``SYNC`` of the enable): the FIFO with one 0 bit per AW the tracker
counts as waiting for its burst, ``w_ahead`` with the tracker's count of bursts held ahead of
their AWs (FIFO and past-bound), ``w_prog`` with ``wr_burst_open`` when no AW waits, all as
the tracker holds them before that tap cycle's handshakes; every pass bit is 0. So the beats
owed to writes opened before the enable are removed, and the writes after it keep their own
beats whenever the tracker's order is exact (it is not after an enable into traffic with its
own state empty: :doc:`axi_tracker`, Enable during traffic). At the disable the state is
cleared and no longer kept.

Mode changes, overflow restarts and flushes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* **Mode change** (``PKT_MODE``): nothing of the filter state changes; a change takes effect at
  the cycle :doc:`bte` (Mode change) defines, from the tracker's ``rd_burst_open`` and
  ``wr_burst_open``, which count every burst, removed or not. Filtering therefore never moves a
  mode change: a stream with the filter in effect has its ``PKT_MODE`` in the cycle the same
  traffic gives without it. The records of that cycle use the new mode with the removal above.
* **Overflow restart** (``PKT_OVERFLOW`` then ``SYNC``): the drops happen in the buffer writer,
  four stages after E0, so E0 keeps its state across dropped cycles (pass bits set by dropped
  address items included). At the restart cycle, before its own handshakes, E0 clears every
  pass bit (tracker entries and FIFO; the FIFO's order and ``w_ahead``, ``w_prog`` are kept).
  From the restart on only transactions whose address item is at or after the ``SYNC`` are
  traced: no beat of a transaction whose address was dropped, or written before the overflow,
  follows, and the decoder drops its open transactions at the ``PKT_OVERFLOW``. The
  data-ahead field stays exact.
* **Flush** (with or without SYNC): nothing of the filter state changes; transactions span
  flushes as in release 1.
* **Disable**: the ``SYNC`` with mode ``BMODE_OFF`` ends the stream; the filter state is
  cleared.

Stream changes
~~~~~~~~~~~~~~

Both are in :doc:`stream`:

* the bus ``PKT_SYNC`` byte becomes ``0000_fooo``: ``f`` = the filter is in effect (constant
  over an enable: the filter registers are quasi-static). With ``f`` 0 the byte is release 1's;
* ``XMARK`` becomes ``110w_wpqe``: ``ww`` the data-ahead field of the cycle's AW handshake
  (00 when the cycle has none), written only with ``f`` 1. An ``XMARK`` is written when any of
  ``ww``, ``p``, ``q``, ``e`` is not 0.

Decoding with ``f`` 1: an AW or AR item marked untracked opens no transaction (none of its
beats follows); an AW item with ``ww = 10`` or ``11`` opens a write that takes no W item (it
completes with its B, if that is shown: an AW with ``ww = 11`` may be tracked and show its
B); with ``ww = 01`` its first beats are missing and the rest follow; at ``PKT_OVERFLOW`` all
open transactions are dropped (the release-1 rule for a B after a restart is not used). No
orphan and no pre-enable response appears.

Pipeline and tracker additions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* **Compares in D1** (``idl_bte_front``): the four 40-bit magnitude compares per address
  channel (eight in all) and the ``AxPROT`` compare, on the D1 register of the capture; the
  AW and AR pass decisions are registered into D2 and carried through D3 with the capture, so
  E0 gets two bits. No cycle is added (the D stages exist to align the tracker's events), and
  E0's logic gains only the selects below. A 40-bit compare is about 1.0 ns against the
  2.5 ns system period.
* **E0**: the pass-bit vectors (``2 * MAX_OUTSTANDING`` flops), the write-data order (256 flops
  and two 8-bit pointers, ``w_ahead``, ``w_prog``, ``w_lost``), the removal of channels before
  the codes are formed (an AND per channel's ``VALID``), the selection of the owner's pass bit
  (an AND-OR over the tracker's one-hot owner vector). About two gate levels on E0's path
  ahead of the codes.
* **Tracker outputs** (``idl_axi_evt_if``, registered, in cycle ``t + TRK_LAT`` for capture
  cycle ``t``): the entry that a tracked start allocates (``rd_start_idx``, ``wr_start_idx``,
  one-hot); for every cycle with ``RVALID`` or ``BVALID`` high the entry the beat or response
  belongs to by the rules of a handshake (``rd_own``, ``wr_own``, one-hot or zero: zero for
  untracked, orphan and pre-enable), computed by the same compare on ``VALID`` instead of the
  handshake; and, for the enable, the count of AWs waiting for their burst and of bursts held
  ahead (before the cycle's handshakes). The tracker's state and its other events are
  unchanged.

Monitors and comparators
------------------------

The filters act only inside the encoders: in the instruction encoder's compare stage and stage
1, and in the bus encoder's D1 compares and E0. The retirement slots that reach the trigger
unit's core-domain comparator slices, the tap signals that reach its bus slices, and the
tracker events that reach the performance monitor (:doc:`pmu`) are taken before them and are
unchanged; the tracker's state machine is unchanged (it only gains outputs). A filtered
instruction still matches a comparator, and a filtered transaction is still counted by the
monitor and in the tracker's counters. The tests check it (:doc:`testplan`, Trace filtering).

Registers
---------

Frame 16 + i (core domain), offsets 0x020 to 0x07C, and frame 20 + j (system domain),
offsets 0x044 to 0x06C; every field, reset value and access rule is in :doc:`registers`. At
reset: no range enabled, privilege mask 0b111, sequencer mask 0xF, start and stop points off,
bus ``CARE`` 0; the instruction filter always holds and the bus filter is not in effect.

Choices where the specification leaves room
-------------------------------------------

* The reserved privilege encoding 2 is filtered as M.
* The reason of a failing slot is the first failing condition in the order privilege, range,
  sequencer state; a stop point always has ``OFF_STOP``.
* A trap slot is evaluated with its epc and its pre-trap privilege, and never turns tracing on.
* The stop point's off records are in the stop instruction's own entry (the stream ends at
  once, not at the next retirement).
* The on point's ``PRIV`` follows its ``SYNC_START``; it is not counted for the periodic SYNC.
* ``TRACE_OFF`` and the off ``SYNC_END`` are written together, only when a ``SYNC_START``
  was written since the last restart.
* The sequencer state crosses through ``idl_cdc_req_ack`` (consistency over latency).
* Instruction encoder, as built (``idl_ite_fcmp``, ``idl_ite_filter``):

  * The ``TRAP`` with unknown handler that a failing slot writes is the event of a traced
    trap slot: when the failing slot's cycle is dropped in an overflow it is counted as a
    dropped event, like any completed event. It is not counted for ``ITE_SYNC_PERIOD`` (the
    off point restarts the decoder, and the on point's ``SYNC_START`` zeroes the count).
    While dropping, stage 1 keeps the flag "a ``SYNC_START`` since the last restart" as if
    the dropped entries had been written (an on point met while dropping sets it, an off
    point clears it), so such a ``TRAP`` is counted exactly when the stream without the
    overflow would carry it, whatever was written before the overflow began. A user reads
    the ``OVERFLOW`` count as the events that stream lost, not as a figure that depends on
    where the buffer filled.
  * Every off point sets the restart flag, also one whose off records are not written (no
    ``SYNC_START`` since the restart) and one met while dropping, so the next traced
    retired instruction is always a ``SYNC_START`` point.
  * The trace state ``on``, ``ss`` and the privilege of the last retired instruction follow
    every slot stage 1 takes, also in a dropped cycle; ``ITE_FILT_STATUS.ON`` and ``SS`` show
    them after the last slot taken. ``ITE_FILT_STATUS.REASON`` and ``ITE_OFF_COUNT`` count
    only the ``TRACE_OFF`` records written into the record buffer.
  * A quasi-static register is locked by ``ITE_CTRL.EN`` as read, not by the effective
    enable, so it is also locked while the non-invasive gate holds an enabled encoder
    disabled. A write accepted after the write that clears ``EN`` (two cycles later at the
    earliest) cannot reach a slot sampled with ``EN`` set: those slots are compared in the
    cycle after their sampling.
  * The ``OVERFLOW`` marker takes the timestamp of the slots it is written ahead of (the
    condition register's), flush entries the timestamp of the cycle after those slots (the
    flush entry's timestamp of release 1), so no instruction packet is stamped below the one
    before it (:doc:`ite`, Overflow).
* Bus: untracked transactions, pre-enable responses and orphans show no beats with the filter
  in effect; W beats ahead of their AW are not traced; pass bits are cleared at an overflow
  restart, not at a flush.
* Bus, as built (:doc:`bte`, Address filter): a tracker entry's pass bit is written at every
  tracked start of that entry and not cleared at its done event; the tracker frees an entry
  before it can allocate it again, so a freed entry's bit is never read before the next start
  writes it (the same stream as clearing it).
* Bus: the ``f`` flag is set on every ``SYNC`` of an enable while the filter is in effect,
  including the ``SYNC`` with mode ``BMODE_OFF`` that ends it, so a decoder that reads only the
  last ``SYNC`` before a cut still knows how the stream before it was filtered.
* Bus: ``BTE_FILT_COUNT`` counts each AW or AR handshake that fails the address or ``AxPROT``
  condition once (not its wait cycles), in the cycles the other event counters count, whatever
  the channel and ID filters; a write to it is ignored without error like every read-only
  register, while a write of ``BTE_FILT_CTRL``, ``BTE_PROT_FILT`` or a ``BTE_RANGE_*`` register
  while enabled or requested answers ``PSLVERR``.
* Bus: the AW whose push finds the order full gets ``ww = 11`` itself (its data can no longer
  be placed); while ``w_lost`` is set nothing is pushed or popped.
* Bus: ``ww`` is a mark of the AW handshake: an AW removed by the channel or ID filters drops
  it with its other marks.

What was run
------------

Instruction encoder: built (``idl_ite_fcmp``, ``idl_ite_filter``, ``idl_ite_seqx``, the
registers in ``idl_ite_regs``); what was run on it is in :doc:`ite` (What was run): lint and
elaboration in both configurations; ``make synth-unit UNIT=ite CONFIG=main`` (53,710 cells,
worst setup slack +597.3 ps port to port, register to register +808.5 ps, the compare stage
not among the 30 worst endpoints, so the estimate under Instruction encoder: pipeline is
met with room); ``tb_ite`` with the filter registers at reset (the encoder's release-1 stream
one cycle later); ``tsl_model_crc_m``; a directed simulation outside the repository of the
cases of this page, read by hand. No reference model, test or covergroup of the filter
decisions exists on this branch; the invariants under Instruction encoder: invariants for
the checkers are only partly checked (:doc:`ite`, Checkers). The release-1 figures of
``top_kernels_m`` and ``top_overflow_m`` were not measured again.

Bus encoder: the bus-encoder sections above are built (:doc:`bte`, Address filter;
:doc:`axi_tracker`, Outputs for the bus encoder's address filter), on commit 6aa3669. What ran
on it:

* ``make lint`` (Verilator ``-Wall`` and slang, both configurations) clean; the format check
  of the changed files clean; ``make elab``: see :doc:`bte` (What was run).
* With every filter register at reset (the stream of release 1): the unit bench ``tb_bte``
  and the top-level bus runs, see :doc:`bte` (What was run).
* With the filter set, only a probe, not a test (the reference model and the tests of the
  filter are written from this page by the verification): ``tb_bte`` with a throw-away test in
  three epochs (``BMODE_BT`` with include ranges on AW and AR, ``BMODE_MT`` with data capture
  and the ``AxPROT`` care bit, ``BMODE_FC`` with exclude ranges), random traffic with half of
  the writes' data before the address, the model's and the decoder's checks switched off:
  the handshakes kept at E0 per channel (AW 65, W 524, B 65, AR 53, R 463 in ``BMODE_BT``)
  and ``BTE_FILT_COUNT`` equalled the counts formed from the agent's record with this page's
  condition (a W beat counted when it is not before its AW), and no orphan mark was written.
  The ``BMODE_MT`` epoch removed every transaction (the agent's ``AxPROT`` values never had
  bit 0 set), so it checked only the removal. Not run with the filter set: the stream bytes
  (``XMARK`` ``ww``, ``SYNC`` ``f``), the enable during traffic, overflow restarts, early
  write responses, ``w_lost`` and the register access rules.
* ``make synth-unit UNIT=bte CONFIG=main``: figures in :doc:`bte` (Timing).
