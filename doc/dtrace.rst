Data-address trace
==================

Release 2 adds the data addresses of loads and stores to the instruction trace of each core
(parameter ``DTRACE`` of ``idl_dts``, :doc:`integration`). This page specifies the ingress
fields, which accesses are traced, the records and where they sit in the instruction stream
(:doc:`stream`), the coding chosen from a measurement on the test programs, the filters and
how they compose with those of :doc:`filter`, the registers, the pipeline of the instruction
encoder (:doc:`ite`), throughput and overflow, the trigger comparators' new source
(:doc:`trig`), the decoder's rules and what the reference model and the scoreboard check. It
is the specification from which the RTL, the reference model and the tests are written; none
of them exists yet: the ``rt_mem_*_i`` ports are collected and ignored (:doc:`known_issues`).

With ``DTRACE`` 0, or with ``DT_CTRL.EN`` 0 (reset), the encoder writes the stream of
:doc:`filter` byte for byte: no data record, the ``SYNC`` payload of release 1.

.. contents::
   :local:

Ingress
-------

Each retirement slot (:doc:`stream`, Retirement ingress) gains four fields, ports
``rt_mem_valid_i``, ``rt_mem_store_i``, ``rt_mem_size_i`` and ``rt_mem_addr_i``
(:doc:`integration`, Release-2 ports), sampled with the slot in the same core cycle:

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``mem_valid``
     - 1
     - the slot's instruction accessed memory through the core's data port
   * - ``mem_store``
     - 1
     - 1 store, 0 load
   * - ``mem_size``
     - 2
     - log2 of the access size in bytes (1 to 8 bytes)
   * - ``mem_addr``
     - 64
     - virtual address of the access's first byte

The fields are read only when the slot is valid and is a retired instruction: a trap slot
(``ITYPE_EXC``, ``ITYPE_INT``) carries no access whatever its ``mem_*`` fields hold; a load
or store that faults is a trap slot and is not an access. ``mem_valid`` is set for exactly one
access per retired load, store, atomic memory operation, load-reserved and
store-conditional (a store-conditional whether or not it wrote; an atomic memory operation
with ``mem_store`` 1), so that a decoder can tell the accesses from the program image alone:
the integrator documents this list for the core, and a decoder uses the same list. An access
split by the core (misaligned) is one access with its first byte's address. The encoder does
not use ``mem_size``: it is neither recorded nor filtered (the decoder has the size from the
instruction); the testbench drives it from the data-address file like the other fields.

Which accesses are traced
-------------------------

An access is **traced** when all of these hold:

* ``DTRACE`` is 1 and ``DT_CTRL.EN`` is 1;
* its slot is traced by the instruction filters (:doc:`filter`, Which slots are traced): an
  access is never traced without its instruction;
* the **data range condition** holds for ``mem_addr``: two ranges ``d`` = 0 and 1, each with
  64-bit inclusive bounds ``DLO_d <= mem_addr <= DHI_d``, an enable and a kind (include or
  exclude), combined as the instruction ranges are: in at least one enabled include range if
  any is enabled, and in no enabled exclude range; with no range enabled it holds. The
  compare is on the first byte's address only: an access that starts below a range and ends
  inside it is not in the range;
* the **load/store select**: ``DT_FILT.LOAD`` for a load, ``DT_FILT.STORE`` for a store.

An access of a traced instruction that fails the range condition or the select is
**untraced**: it writes no address, and it is counted (below). An access of an instruction
that the instruction filters do not trace lies in a gap of the instruction stream (between a
``SYNC_END`` and the next ``SYNC_START``) and is neither traced nor counted. The data filters
never turn instruction tracing off or on, write no ``TRACE_OFF`` and change no instruction
record: with ``DT_CTRL.EN`` 1 the instruction records are those of :doc:`filter`, with the
data records and the longer ``SYNC_START`` added.

Data records
------------

Each core's encoder keeps two pieces of state that a decoder mirrors:

* the **data base** ``B``, 64 bits: the address of the last traced access;
* the **untraced count** ``U``, 16 bits: the untraced accesses since the last traced access,
  the last ``SKIP`` record or the last ``SYNC_START``, whichever is latest.

A traced access at address ``A`` writes one ``DATA`` record carrying ``U`` and ``A`` as a
difference against ``B``, as the bus coder codes its fields (:doc:`stream`, Record
encodings, Differences): sign ``s = 1`` when ``A < B`` (unsigned), magnitude
``|A - B|`` (modulo 2^64) in ``n`` bytes little-endian, ``n`` the position of its highest
nonzero byte plus one (0 when ``A = B``). Then ``B := A`` and ``U := 0``. An untraced access
adds one to ``U``; an untraced access that finds ``U`` at 65535 writes a ``SKIP`` record with
``U`` and sets ``U := 0`` (the record stands for those 65535 accesses and this one).

The records use the reserved first-byte codes ``1110_1xxx`` (``IREC_DATA_PFX`` in
``idl_pkg``) inside ``PKT_INST`` payloads:

.. list-table:: Data-address records
   :header-rows: 1

   * - Name
     - Bytes
     - Layout
   * - ``DATA`` equal
     - 1
     - ``1110_1000``: ``A = B``, ``U = 0``
   * - ``DATA`` short
     - 1 + n
     - ``1110_1snn`` with ``nn`` = 01, 10 or 11: sign ``s``, ``n = nn`` magnitude bytes (1 to
       3), ``U = 0``; then the ``n`` magnitude bytes
   * - ``DATA`` long
     - 2 + c + n
     - ``1110_1100``, then byte 1 ``suuu_nnnn``: sign ``s``, ``n = nnnn`` magnitude bytes (0 to
       8); ``uuu`` = ``U`` when 0 to 6 (``c = 0``), or ``111``: two bytes ``U[15:0]`` follow
       (``c = 2``, ``U`` 7 to 65535); then the ``n`` magnitude bytes
   * - ``SKIP``
     - 2 + c
     - ``1110_1100``, then byte 1 ``0uuu_1111``, count bytes as in ``DATA`` long: no address;
       stands for ``U + 1`` untraced accesses; ``B`` unchanged

The encoder writes the shortest form: equal or short when ``U = 0`` and ``n <= 3``, long
otherwise. Byte 1 values with ``nnnn`` 9 to 14, and ``SKIP`` with ``s = 1``, are reserved
(decoding errors). A record is at most 12 bytes, and its first byte is never 0xFF (:doc:`stream`,
Instruction records, on the reserved codes). Load or store and the size are
not in the record: the decoder reads them from the instruction.

The coding was chosen by measurement (Coding choice, below): differential coding costs fewer
bits than slicing on every test program.

Placement in the stream
-----------------------

The records of one slot (:doc:`stream`, Instruction records; :doc:`filter`, Off points) and
its data record are written in this order:

1. the event the slot completes (``HIT``, ``MISS``, ``TRAP``), its ``PRIV``, a
   ``SYNC_START`` at the slot (periodic, restart or on point) and the on point's ``PRIV``;
2. the slot's ``DATA`` or ``SKIP`` record;
3. the slot's off records (``TRACE_OFF``, ``SYNC_END``) at a stop point.

Slots follow one another in slot order, and cycles in time; the ``OVERFLOW`` message of a
cycle is before its slots, its flush entry (a flush's ``TRAP`` with ``nh = 7`` and
``SYNC_END``) after them. So a data record follows every record of its own and earlier slots
up to its slot's ``SYNC_START``, and precedes every record of later slots, in the same cycle
or later. In particular it precedes the record that ends its basic block (the ``HIT``,
``MISS`` or ``TRAP`` completed at a later slot, or the ``SYNC_END``), which is the record
whose decoding walks the access: a decoder always holds the data record before it meets its
access (Decoding).

.. list-table:: Cases at ``RETIRE_WIDTH`` 2 (``L``, ``S``: traced load and store)
   :header-rows: 1

   * - Slots of one cycle
     - Records, in stream order
   * - slot 0 ``L``, the target of a branch ``b`` of an earlier cycle; slot 1 sequential
     - ``HIT`` or ``MISS{b, L}``, ``DATA(L)``
   * - slot 0 taken branch ``b``; slot 1 ``L`` at its target
     - ``HIT`` or ``MISS{b, L}`` (completed by slot 1), ``DATA(L)``
   * - slot 0 ``L``; slot 1 ``S``
     - ``DATA(L)``, ``DATA(S)``: a load or store is sequential, so slot 1 completes no event
   * - slot 0 ``L``; slot 1 a branch
     - ``DATA(L)``; the branch's record follows in the cycle of its target
   * - slot 0 ``L``, first instruction after a restart (enable, ``OVERFLOW``)
     - [``OVERFLOW``], ``SYNC_START{L}`` with base 0, ``DATA(L)`` against 0
   * - slot 0 ``S`` at the stop point; slot 1 ``L`` at the start point
     - ``S``'s event, ``DATA(S)``, ``TRACE_OFF(STOP)``, ``SYNC_END{S}``; ``SYNC_START{L}``
       with base 0, [``PRIV``], ``DATA(L)`` against 0
   * - slot 0 ``L``; slot 1 fails the instruction filters
     - ``DATA(L)``; slot 1's off records; slot 1's access is in the gap (not counted)
   * - slot 0 an untraced access (data filters); slot 1 ``L``
     - ``DATA(L)`` with ``U`` one more than before slot 0

**Repeat folding.** For repeat folding (:doc:`stream`, Repeat folding) a data record is a
record other than ``HIT``, as ``PRIV`` is: it writes the open run first and empties the
history. A loop whose body has a traced access therefore writes one ``HIT`` per iteration
where release 1 folded them; the stream order stays the program order, which is what the
decoder's association and the model's byte compare rely on. Folding across data records is
not specified.

SYNC, restarts and the base
---------------------------

**SYNC payload.** While ``DT_CTRL.EN`` is 1 every ``SYNC_START`` carries the data base:
byte 0 ``0000_dkpp`` with ``d = 1``, bytes 1 to 8 the pc, bytes 9 to 16 ``B`` (17 bytes;
the packet is at most 25 bytes). ``B`` is the base before the ``SYNC_START``'s own
instruction, so that instruction's data record is coded against it. A ``SYNC_END`` carries no
base (``d = 0``, 9 bytes). With ``DT_CTRL.EN`` 0 the ``d`` bit is 0 and the payload is that
of release 1. A decoder that starts at any ``SYNC_START`` (a wrapped buffer) has the base.

**Count at a SYNC_START.** ``U`` restarts at every ``SYNC_START``, periodic ones included:
the untraced accesses before it are never reported (before the ``SYNC_START``'s own
instruction ``U := 0``). A decoder that starts at a periodic ``SYNC_START`` thus needs nothing
from before it.

**Restarts.** ``B := 0`` and ``U := 0`` at every restart of the instruction encoder: at the
enable, when the ``OVERFLOW`` marker is written, and at every ``SYNC_END`` (a flush that asks
for one, and the ``SYNC_END`` of a filter off point). The restarting ``SYNC_START`` therefore
carries base 0, and the first data record after it is coded against 0. The reset makes the
stream after a restart independent of which accesses an overflow dropped or a gap hid, for the
decoder and for the reference model alike; its cost is one longer record per restart (6 bytes
for an address of 32 significant bits, instead of 2 or 3). A ``SYNC_START`` that is not a restart
(periodic) keeps ``B``.

**Filter off and on.** Tracing off by the instruction filters ends with a ``SYNC_END`` (a
restart): ``B`` and ``U`` are 0 from there, the gap's accesses are not seen, and the on point's
``SYNC_START`` carries base 0. Changing ``DT_FILT`` while tracing needs no restart: the
accesses sampled from the edge that accepts the write are filtered with the new value, and the
ones it excludes are counted in ``U``.

**Flush, disable, prohibited interval.** As in :doc:`ite` (Flush, Enable) and :doc:`filter`:
a flush's ``SYNC_END`` follows the data records of the slots before it; the stream of a
disable ends there. The data records of the last cycle before a disable are written (the
cycle's slots are traced, :doc:`ite`, Enable).

Coding choice
-------------

Differential coding is the approach for data addresses that the reference document "SoC
tracer architecture using AHB bus" names in its introduction; slicing is what this
encoder does for instruction addresses. Both candidates were measured on the data addresses
of the test programs, every record counted with its header bits and its count of untraced
accesses:

* **differential**: the records above;
* **sliced**, as the address compressor slices (:doc:`stream`, Instruction records): four
  16-bit slices against ``B``, ``ns`` the highest differing slice plus one, header
  ``1110_1nnn`` with ``nnn = ns`` (0 to 4) when ``U = 0`` (``1 + 2 ns`` bytes), else a long
  form ``1110_1101`` with byte 1 ``0uuu_0nnn`` and the same count bytes (``2 + c + 2 ns``).

Each program starts with ``B = 0`` (as at a restart). "All" traces every access (``U`` always
0); "stores" traces stores only, so each store's record counts the loads before it.

.. list-table:: Bits per traced access (``qemu_daddr.py --measure``)
   :header-rows: 1

   * - Program
     - Instructions
     - Loads
     - Stores
     - All: diff
     - All: slice
     - Diff saves
     - Stores: diff
     - Stores: slice
     - Diff saves
   * - crc32
     - 64,691
     - 3,860
     - 2,117
     - 20.71
     - 24.01
     - 13.7 %
     - 16.08
     - 24.05
     - 33.2 %
   * - memcpy
     - 37,007
     - 4,352
     - 3,851
     - 21.00
     - 24.00
     - 12.5 %
     - 18.70
     - 26.68
     - 29.9 %
   * - fir
     - 58,771
     - 13,872
     - 1,177
     - 22.69
     - 24.00
     - 5.5 %
     - 23.90
     - 31.88
     - 25.0 %
   * - matmul
     - 51,517
     - 11,564
     - 3,921
     - 20.76
     - 21.17
     - 1.9 %
     - 23.62
     - 30.81
     - 23.3 %
   * - sort
     - 44,203
     - 7,146
     - 6,913
     - 16.03
     - 24.00
     - 33.2 %
     - 23.77
     - 31.72
     - 25.1 %
   * - fsm
     - 87,751
     - 14,043
     - 5,052
     - 20.44
     - 21.79
     - 6.2 %
     - 24.08
     - 31.44
     - 23.4 %
   * - six kernels
     - 343,940
     - 54,837
     - 23,031
     - 20.22
     - 22.90
     - 11.7 %
     - 22.26
     - 29.96
     - 25.7 %
   * - loop20k
     - 20,039
     - 2,460
     - 372
     - 16.05
     - 24.01
     - 33.1 %
     - 16.26
     - 24.15
     - 32.7 %

Differential coding costs fewer bits on every program: 11.7 % fewer over the six kernels
with every access traced (20.22 against 22.90 bits per access), 25.7 % fewer with stores only
(22.26 against 29.96), between 1.9 % (matmul, whose loads alternate between two arrays a few
KiB apart: two magnitude bytes or one slice, three bytes either way) and 33.2 %. It wins
because its size step is a byte, not 16 bits: the common strides (4, 8, a stack frame) take
one magnitude byte, two bytes in all, where a slice takes three. The four trap programs show
the same order (diff 8.5 to 16.9 bits, slice 8.8 to 23.8). Figures from the commands under
What was run; the programs and their commit logs are those of ``make cases``.

Decoding
--------

A decoder of an instruction source keeps, besides ``next_pc``, the dictionary and ``R``
(:doc:`stream`, Decoding): ``B``, a queue ``Q`` of data records read but not yet assigned, and
``k``, the accesses walked since the last assigned record. It needs the program image to know
which walked instructions are accesses (the integrator's list, Ingress), as it needs it for
instruction lengths with compressed code.

* ``SYNC_START{pc, base}``: walk up to ``pc`` as before; ``Q`` must then be empty; ``B :=
  base``, ``k := 0``. A ``SYNC_START`` without ``d`` while data records appear is an error.
* ``DATA``: ``A = B + mag`` or ``B - mag`` (modulo 2^64), ``B := A``; append ``{A, U}`` to
  ``Q``. ``SKIP``: append ``{skip, U}``.
* Walking (``HIT``, ``MISS``, ``TRAP``, ``SYNC_END``, ``SYNC_START`` emit instructions as
  before): for each access walked, if ``Q`` is not empty and ``k`` equals its head's ``U``, the
  access is the head's: its address ``A`` (or untraced, for ``SKIP``); pop the head, ``k :=
  0``. Otherwise the access is untraced, ``k := k + 1``; ``k`` greater than the head's ``U`` is
  an error.
* ``SYNC_END{pc}``: walk through ``pc``; ``Q`` must then be empty; ``B`` unknown until the next
  ``SYNC_START``. ``OVERFLOW``: ``Q`` is dropped, ``B`` unknown.
* Records before the first ``SYNC_START``, and between an ``OVERFLOW`` and the next
  ``SYNC_START``, are ignored.

Since every data record precedes the record that walks its access (Placement), the head of
``Q`` is always present when its access is walked, and every access walked with ``Q`` empty is
untraced. So each record is associated with its exact load or store; an access after the last
record before a ``SYNC_END`` is untraced.

Pipeline
--------

::

  slots, mem --> [ingress reg] --compare--> [condition reg] --stage 1--+
                                                                       |
      +----------------------------------------------------------------+
      |
      +--> record buffer --> [S2] --> [S3] --+
      |                                      +--merge--> [S4] --> message
      +--> data buffer ----> [D1] --> [D2] --+

**Compare stage** (``idl_ite_fcmp``, :doc:`filter`, Instruction encoder: pipeline): per slot,
in parallel with the pc compares, the four 64-bit magnitude compares of ``mem_addr`` with
``DLO_d`` and ``DHI_d``, the data range condition and the load/store select: one bit
``dcond``. The ingress and condition registers gain per slot ``mem_valid``, ``mem_store``
and ``mem_addr`` (66 bits; ``mem_size`` is not kept), the condition register also ``dcond``.
About 1.6 ns against the 2.22 ns period, as the pc compares (a 64-bit carry chain and three
gate levels); eight more compares at ``RETIRE_WIDTH`` 2, and each ``mem_addr`` bit drives
four.

**Stage 1.** A slot's access is traced when ``mem_valid``, not a trap slot, ``dcond``,
``DT_CTRL.EN`` and the slot's traced bit of the filter chain hold: one AND after that bit.
``U`` is a register; its next values (``U + 1``, ``U + 2``, the saturation flags) are
computed from the register beside the chain and selected by the slots' traced and untraced
bits, as stage 1 already selects its precomputed counts. ``B`` is a register updated by a
multiplexer (the last traced ``mem_addr`` of the cycle, or 0 at a restart); the base before
each slot, needed by a ``SYNC_START`` at that slot, is a multiplexer of ``B`` and slot 0's
address. No subtraction and no compare in stage 1. Stage 1 writes, with the cycle's entries:

* into the record buffer entry of a ``SYNC_START``, the base (64 bits more per entry, 260);
* into the **data buffer**, one entry per cycle with a data record: per slot a valid bit,
  ``SKIP``, ``A``, ``U``, a restart bit (``B`` is 0 before this record) and a 7-bit
  **position**, the number of instruction records (modulo 128) written before it in stream
  order; and the cycle's timestamp. ``DDEPTH = 8 * RETIRE_WIDTH`` entries of 228 bits at
  ``RETIRE_WIDTH`` 2, flops with ``RETIRE_WIDTH`` write ports merged into one entry.

**D1** (gated clock): the head entry's records, subtracted in both directions against their
bases, as the bus coder's C1 (:doc:`bte`, Pipeline): slot 0 against ``B_lane`` (0 when its
restart bit is set), slot 1 against slot 0's address when both are in the entry, else against
``B_lane``; ``B_lane`` then takes the entry's last address. Four 64-bit subtractions at
``RETIRE_WIDTH`` 2, about 1.3 ns. ``B_lane`` equals stage 1's ``B`` for every record written,
since a dropped cycle is always followed by a restart.

**D2**: per record the sign, the magnitude multiplexer, the size-of (byte-wise OR and a
priority encoder), the form (``U = 0`` and ``n <= 3``; ``U <= 6``), the packed bytes (up to
12), then the two records of the entry concatenated (the second shifted by the first's
length, 1 to 12 bytes: four multiplexer levels) into one **data item** of at most 24 bytes.
About 1.2 ns, as the bus coder's C2. D1 and D2 take one entry per cycle; the data item reaches
stage 4 as the instruction records do, two stages after the buffer.

**Stage 4.** It counts the instruction records it takes (7 bits, modulo 128) and takes, per
cycle, one item: the data item at the head when its position equals that count (every
instruction record before it has been taken), else the instruction record from stage 3. When
the two records of a data entry have different positions (slot 0 at a stop point and slot 1
at an on point, the only case at ``RETIRE_WIDTH`` 2), D2 offers them as two items. A data item
takes the path of a record other than ``HIT``: the open run is written in front of it, the
history is emptied, and the item must fit with the run, else the message closes and the item
opens the next. The byte shifter is unchanged (five levels, 0 to 31 bytes); the record input
widens from 19 to 24 bytes. Stage 3 packs the ``SYNC_START`` with its base (17 bytes). No
divide and no modulo on signals: the positions are counters that wrap at 128, compared for
equality; 128 exceeds the records that can be in the pipeline (16 entries of up to five
records and three in stages 2 to 4).

**Latency.** A data record reaches stage 4 in the same cycle as an instruction record of the
same slot would (edge 5 with the compare stage). **Clock gating**: ``quiet`` (:doc:`ite`,
Clock gating) also needs the data buffer, D1 and D2 empty.

Throughput and overflow
-----------------------

Every cycle, the compare stage and stage 1 take ``RETIRE_WIDTH`` slots with their accesses,
two accesses at ``RETIRE_WIDTH`` 2; the core is never stalled. A cycle writes at most one data
entry, whatever number of accesses it has, and D1 and D2 take one entry per cycle, so the data
lane sustains two accesses per cycle. Stage 4 takes one item per cycle, a data item or an
instruction record: the encoder sustains the retirement rate while data items plus
instruction records stay below one per cycle on average. Measured on the commit logs as if
the instructions retired two per cycle (``qemu_daddr.py --measure``, "two per cycle"), the
data items per cycle are 0.185 (crc32), 0.395 (fir), 0.540 (matmul), 0.633 (sort), 0.435
(fsm), 0.429 (memcpy), and the discontinuities and traps per cycle 0.240 to 0.334: at most
0.967 items per cycle (sort) before ``PRIV`` and ``SYNC`` records, so sort at two
instructions every cycle is at the limit, and any packetizer back-pressure leads to overflow
there. Beyond that the packetizer and the funnel set the sustained rate (about 2.5 bytes a
data record), as for instruction trace.

Short excess goes into the record buffer (instruction records) and the data buffer (one entry
a cycle with accesses): 16 entries each at ``RETIRE_WIDTH`` 2.

**Overflow** (:doc:`ite`, Overflow): a cycle is written when all its instruction entries fit
and, if it has a data record, the data buffer has a free entry; otherwise the whole cycle,
instruction entries and data entry, is dropped. The dropped data records are added to the
``OVERFLOW`` count (its meaning, records dropped, holds) and to ``DT_DROP_COUNT``;
``ITE_DROP_COUNT`` keeps counting events only. The overflow closes in the first cycle with
``RETIRE_WIDTH + 1`` free record-buffer entries and one free data-buffer entry; the marker is
a restart: ``B := 0``, ``U := 0``, and the restarting ``SYNC_START`` carries base 0.

Registers
---------

Frame 16 + i (core i domain), offsets 0x080 to 0x0AC, free in :doc:`registers` (the
instruction encoder's registers end at 0x07C). Quasi-static registers follow the frame's rule:
a write while ``ITE_CTRL.EN`` reads 1 answers ``PSLVERR`` and changes nothing.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x080
     - ``DT_CTRL``
     - RW, quasi-static
     - [0] ``EN``: data-address trace (reset 0); [31:1] 0. Read at every ``SYNC_START``
       (the ``d`` bit) and in stage 1
   * - 0x084
     - ``DT_FILT``
     - RW, live
     - reset 0x00000003. [0] ``LOAD``: trace loads (reset 1); [1] ``STORE``: trace stores
       (reset 1); [5:4] ``RANGE_EN``: bit ``4 + d`` enables data range ``d`` (reset 0); [9:8]
       ``RANGE_EXCL``: bit ``8 + d`` makes range ``d`` an exclude range (reset 0); other bits
       0. Slots sampled at the edge that accepts the write and later are compared with the new
       value
   * - 0x088
     - ``DT_REC_COUNT``
     - RO
     - ``DATA`` and ``SKIP`` records written into the data buffer since reset (saturating)
   * - 0x08C
     - ``DT_DROP_COUNT``
     - RO
     - data records dropped in overflows since reset (saturating)
   * - 0x090 + 0x10 d (d = 0, 1)
     - ``DT_RANGE_LO_L(d)``
     - RW, quasi-static
     - ``DLO_d`` [31:0] (reset 0)
   * - 0x094 + 0x10 d
     - ``DT_RANGE_LO_H(d)``
     - RW, quasi-static
     - ``DLO_d`` [63:32] (reset 0)
   * - 0x098 + 0x10 d
     - ``DT_RANGE_HI_L(d)``
     - RW, quasi-static
     - ``DHI_d`` [31:0], inclusive (reset 0)
   * - 0x09C + 0x10 d
     - ``DT_RANGE_HI_H(d)``
     - RW, quasi-static
     - ``DHI_d`` [63:32] (reset 0)

The frame's registers then end at 0x0AC; any other offset answers ``PSLVERR``. At reset
``DT_CTRL.EN`` is 0 and the stream is that of :doc:`filter`; with ``EN`` 1 and the other
fields at reset every access of a traced instruction is traced.

**DTRACE = 0.** The offsets 0x080 to 0x0AC stay registers of the frame: every field reads 0
and every write is ignored without ``PSLVERR`` (also while ``ITE_CTRL.EN`` is 1, since nothing
can change). Software finds the feature by writing ``DT_CTRL.EN`` with 1 while the encoder is
disabled and reading it back. Until the RTL is built these offsets answer ``PSLVERR`` in both
configurations (:doc:`known_issues`).

Trigger comparators
-------------------

A new source kind for the comparators (:doc:`trig`, Comparators), ``CMP_CTRL.SRC`` 5:

.. list-table::
   :header-rows: 1

   * - SRC
     - Name
     - Lane(s) observed; x is the value compared
   * - 5
     - ``CSRC_DA``
     - core ``IDX``: every retirement slot with ``valid`` and ``mem_valid`` set and ``itype``
       not a trap slot; x = ``mem_addr``. Both slots of a cycle are compared.

SRC 6 and 7 stay reserved. With ``DTRACE`` 0, SRC 5 never matches (as a reserved source) and
enables no slice. The source sits in the core domain like ``CSRC_PC``: each core gets a
second input register (``RETIRE_WIDTH`` x 64 bits, loaded when a lane with ``mem_valid`` is
valid, with its own clock gate open while a slice selects it), and a slice's compare takes its
value from the pc or the data input register by ``SRC`` (a two-input multiplexer before the
compare, static while the comparator is locked). Hits, hit counts, latency and the
configuration lock are those of ``CSRC_PC``. Like every comparator source it is taken before
the filters: the data filters and ``DT_CTRL.EN`` do not change what it matches.

Reference model and scoreboard
------------------------------

**Stimulus.** The testbench's retirement agent reads each program's commit log
(``build/cases/<name>.commit``) and, line by line, its data-address file
(``dv/scripts/qemu_daddr.py``, below): the same number of lines, the same pc on each line
(the script checks it), the ``mem_*`` fields of the slot. A trap line has ``mem_valid`` 0.

**Reference model** (``dv/model``, from this page, not from the RTL): it keeps ``B``, ``U``,
the data filters and the placement rules, and produces the expected records and ``SYNC``
payloads from the slots it is given; its overflow points come from the observed cycles, as
for instruction trace, and after each restart its records do not depend on what was dropped.

**Scoreboard.** The instruction source's packets compared byte for byte with the model's.
Independently of the model, the decoder of the testbench (the rules under Decoding, with the
program's disassembly for the accesses) rebuilds the flow with its data addresses and checks:
every traced access's address equals the data-address file's; every access the filters
exclude is untraced and every one they pass is traced, outside gaps and overflows; each
``SYNC_START``'s base equals the last traced address before it (0 after a restart); ``Q`` is
empty at every ``SYNC_START`` and ``SYNC_END``; ``DT_REC_COUNT`` and ``DT_DROP_COUNT`` equal
the records seen and dropped.

**Checkers** (bound, with the RTL): a data entry only in a cycle with a traced or ``SKIP``
access and only while ``DT_CTRL.EN``; positions non-decreasing in stream order; ``B_lane``
equal to the base of each ``SYNC_START`` at stage 4; no data record between a restart and the
next ``SYNC_START``; a dropped cycle drops both lanes.

**Tests to write** (:doc:`testplan`): the kernels with data trace on (all accesses, loads
only, stores only, an include and an exclude range, ranges on the stack and on the data
section); periodic ``SYNC`` at a load; overflow under packetizer back-pressure with the base
reset; stop and start points on loads and stores; ``DT_FILT`` written while tracing; a
``SKIP`` (a range that excludes more than 65535 accesses); ``DTRACE`` 0 in the smallest
configuration (registers read 0, stream unchanged); ``CSRC_DA`` comparators on a store
address, with the filters excluding it.

Choices where the specification leaves room
-------------------------------------------

* Data records follow their own slot's records and precede later slots' records, so they
  precede the record that walks their access; holding them until the end of the basic block
  would need a buffer of unbounded depth in straight-line code.
* Differential coding (measured); access size and load/store are not recorded.
* ``U`` restarts at every ``SYNC_START``; ``B`` and ``U`` are reset to 0 at every restart;
  every ``SYNC_START`` carries the base while ``DT_CTRL.EN`` is 1.
* The data range compare uses the first byte's address.
* A data record empties the repeat history (no folding across data records).
* A cycle writes one data entry; stage 4 takes one item per cycle.
* Data records are not events for ``ITE_SYNC_PERIOD``.
* ``DT_CTRL.EN`` is quasi-static (the ``SYNC`` layout does not change under a running
  stream); ``DT_FILT`` is live.

What was run
------------

Only the data-address script and the measurement; nothing of the RTL, model or tests of this
page exists, so no simulation, lint or synthesis covers it, and the timing figures are
logic-depth estimates on the scale of :doc:`ite` (Timing).

* ``make cases``: the programs, disassemblies and commit logs (all eleven ``OK``).
* Per program ``p`` of ``dv/tests/cases`` (crc32, fir, matmul, sort, fsm, memcpy, loop20k and
  the four trap programs): ``qemu-system-riscv64`` with the flags of ``SW_QEMU_FLAGS`` in
  ``dv/sw.mk`` and ``-d exec,cpu,nochain,int`` (``cpu`` added), ``-kernel
  build/cases/p.elf -D p.log``, then ``python3 dv/scripts/qemu_daddr.py p.log
  build/cases/p.dis build/cases/p.commit -o p.daddr --measure``: exit status 0 on all eleven,
  the figures above. The log is about 100 MB per kernel (34 lines per instruction) and the
  script takes about 5 s per kernel on a loaded machine, about 45 s for the eleven with QEMU;
  it is therefore not part of ``make cases``.
* Failure checks, each seen to exit with status 1 and a message: the same log against
  another program's commit log, a log cut in the middle of a register dump, a commit log
  with one pc changed and one with an unparsable line, and a log made without ``cpu`` (the
  one of ``make cases``).
* Plausibility of the addresses (a one-off check on the output files, not in the script):
  every address of the eleven programs is aligned to its size and lies in RAM, at the
  finisher (the last store) or, for trap_timer, in the timer's registers; memcpy's addresses
  fall in the source and destination buffers that ``nm`` gives for its ELF.

``qemu_daddr.py`` handles the loads and stores of RV64 (``lb`` to ``ld``, ``lbu`` to ``lwu``,
``sb`` to ``sd`` and the floating-point ``fl*``/``fs*``); it fails on atomics (``amo*``,
``lr``, ``sc``), on any other instruction with a memory operand and on compressed code (the
programs are built without the A and C extensions).
