Tap capture register and outstanding tracker
============================================

Every AXI4 tap is observed by a capture register ``idl_axi_capture`` and an outstanding tracker
``idl_axi_tracker``, both in the system domain. The capture register takes a registered copy
of the five channels from the pins. The tracker matches the copy's handshakes into
transactions and hands transaction events (``idl_axi_evt_if``) to the bus trace encoder and to
the performance monitor of the tap (:doc:`pmu`). Both modules sit inside the tap's
``idl_tap_trace``.

.. contents::
   :local:

Capture register
----------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Function
   * - ``clk_i``, ``rst_ni``
     - in
     - system clock, synchronous reset
   * - ``en_i``
     - in
     - capture enabled
   * - ``tap`` (``idl_axi_if.tap``)
     - in
     - the tap pins: every signal of AW, W, B, AR and R
   * - ``cap`` (``idl_axi_if.mon_drv``)
     - out
     - the registered copy
   * - ``en_o``
     - out
     - ``en_i`` registered: high in the cycles in which ``cap`` can show a handshake

Every signal of the tap is registered once, so the copy is one system cycle behind the pins.

* **Valids** (``awvalid``, ``wvalid``, ``bvalid``, ``arvalid``, ``rvalid``) are control
  registers, reset to 0, loaded with ``en_i & valid`` in every cycle. While ``en_i`` is low
  they read 0, so no handshake is seen; the first cycle with ``en_i`` high again loads the
  pins.
* **Readys** are control registers, reset to 0, loaded from the pins while ``en_i`` is high
  and held while it is low.
* **Payloads** of a channel (IDs, address and control, data, strobes, last, responses) are
  datapath registers without reset, loaded when ``en_i`` and that channel's valid are both
  high. While a channel's valid is low its copied payload holds the last payload seen with
  valid high (AXI4 gives no meaning to a payload without valid; holding it saves the data
  registers' toggling and gives the differential coder a stable previous value). A consumer
  reads a payload only in a cycle in which the copied valid is high. Before the first valid
  cycle after reset the payload copy is unknown.

``en_o`` is the register ``en_q <= en_i`` (reset 0): the capture output shows handshakes exactly
in the cycles with ``en_o`` high. The tracker's ``en_i`` is connected to ``en_o``.

Tracker ports and parameters
----------------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Function
   * - ``clk_i``, ``rst_ni``
     - in
     - system clock, synchronous reset
   * - ``en_i``
     - in
     - tracking enabled (the capture register's ``en_o``); low clears the tracker's state
   * - ``preen_en_i``
     - in
     - pre-enable classification on (``BTE_SETTLE[31]`` of the tap's encoder frame,
       :doc:`bte`); see Enable during traffic
   * - ``settle_i``
     - in
     - settle window in system cycles (``BTE_SETTLE[15:0]``)
   * - ``cap`` (``idl_axi_if.tap``)
     - in
     - the capture register's copy
   * - ``evt`` (``idl_axi_evt_if.tracker``)
     - out
     - transaction events and levels, all registered
   * - ``err_o``
     - out
     - one-cycle pulse in the cycle of each protocol-error event (``rd_orphan | wr_orphan |
       (wr_done_valid & wr_done_early)``), for the tap protocol-error bit of frame 0

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Function
   * - ``MAX_OUTSTANDING``
     - 1 to 16
     - entries of the read table and of the write table
   * - ``W_EARLY``
     - 1 to 16, default 4
     - completed write data bursts held while their AW has not arrived

Both are checked at elaboration. ``TRK_LAT = 3``, ``TXN_BYTES_W = 12``, ``TXN_LAT_W = 16`` and
``TXN_OCC_W = 5`` are fixed in ``idl_pkg``; the tracker's own widths are in
``idl_axi_tracker_pkg``.

Definitions
-----------

A **handshake** of a channel is a cycle at the capture output with that channel's valid and
ready both high. A read is opened by its AR handshake and ends with the R beat that has
``rlast`` set; a write is opened by its AW handshake and ends with its B handshake.

**Bytes of a read beat.** Let ``S = 2^AxSIZE`` (``AxSIZE`` above 3, wider than the 64-bit
bus, counts as ``S = 8``) and ``a = AxADDR mod S``. The first beat of a burst carries the
``S - a`` byte lanes from the start address to the end of its ``S``-byte container. A later
beat of an INCR or WRAP burst carries ``S`` bytes; every beat of a FIXED burst carries
``S - a`` bytes. The reserved burst type ``0b11`` counts as INCR. A read's ``rd_done_bytes``
is the sum over the beats the tap delivered, saturating at ``2^TXN_BYTES_W - 1``; for a legal
burst it equals ``S - a + AxLEN * S`` (INCR, WRAP) or ``(AxLEN + 1) * (S - a)`` (FIXED).

**Bytes of a write beat** are the strobe bits set in ``wstrb``. A write's ``wr_done_bytes`` is
the sum over the beats of its data burst (the beats up to and including the ``wlast`` that
ends it), saturating at ``2^TXN_BYTES_W - 1``.

**Response of a read**: the response of its first beat whose response is not ``OKAY``
(``EXOKAY``, ``SLVERR`` or ``DECERR``), else ``OKAY``. **Response of a write**: ``bresp``.

**Latency**: cycles from the address handshake to the last R beat (read) or to the B
handshake (write), both taken at the capture output, saturating at ``2^TXN_LAT_W - 1``.
Since a response follows its address handshake by at least one cycle, the latency is at least
1.

Pipeline and event timing
-------------------------

A handshake visible at the capture output in cycle ``t`` produces its events in cycle
``t + TRK_LAT = t + 3``, for every event kind and every level, so the events of one tap
keep the order of the handshakes. Three register stages:

1. **Compare** (cycle ``t``, combinational from the capture output, registered at its end).
   The handshakes are qualified; the R beat's ID and the B response's ID are compared in
   parallel with the ID of every valid entry of their table; the oldest matching entry is
   selected (one-hot); the popcount of ``wstrb`` is formed.
2. **Update** (cycle ``t + 1``). Address handshakes allocate entries; the selected entry of an
   R beat adds the beat's bytes and response; the last R beat and the B response free their
   entry; the completion of a write data burst writes its bytes into the write it belongs to;
   the levels are updated. The start and done events are registered.
3. **Event** (cycle ``t + 2``). The latency of a done event is formed and saturated; the
   transaction's payload is read from the payload register file; orphans and levels are
   registered. The ``evt`` outputs in cycle ``t + 3`` are registers (the payload of a done
   event is the register file's read register).

A read of one beat opened in cycle ``t`` (AR) and answered in cycle ``t + 1`` (R, the earliest
a slave may answer)::

    cycle            t          t+1         t+2         t+3          t+4
    capture output   AR id=5    R id=5 last
    1 compare        -          R: match  (forwarded from the
                                allocation of AR id=5 in stage 2)
    2 update                    AR: alloc k R: update k, free k
    3 event                                 start       done: lat, payload read
    evt                                                 rd_start     rd_done (lat = 1)
                                                        occ=1        occ=0

A start and the done of the same transaction are never in the same cycle. In one cycle up to
one start and one of done, orphan and pre-enable per direction can be valid (the capture output
holds at most one handshake per channel per cycle). The events of ``idl_axi_evt_if`` are, per
direction, ``*_start_valid`` (with the payload and ``*_start_tracked``), ``*_done_valid``
(with payload, bytes, response, latency and, for writes, ``wr_done_early``), ``*_orphan`` and
``*_preen``, and the levels ``*_occ`` and ``*_burst_open``.

Outputs for the bus encoder's address filter
--------------------------------------------

Seven more outputs of ``idl_axi_evt_if`` serve the address and ``AxPROT`` filter of the bus
encoder (:doc:`filter`, Pipeline and tracker additions); the performance monitor reads none of
them, and the tracker's state and its other events are unchanged. All are registers, in cycle
``t + TRK_LAT`` for the capture-output cycle ``t``, like every other event:

* ``rd_start_idx``, ``wr_start_idx`` (``TRK_ENT_MAX`` = 16 bits): with ``*_start_valid`` and
  ``*_start_tracked``, the entry the start allocates, one-hot; 0 for an untracked start.
* ``rd_own``, ``wr_own`` (16 bits): in every cycle with ``RVALID`` or ``BVALID`` high at the
  capture output (a wait cycle or the handshake), the tracked entry the beat or response
  belongs to by the rules of a handshake: the selected entry of the compare stage (with the
  forwarding of that cycle's allocation and free) when its skip count is 0, else 0. So it is
  0 for a beat of an untracked transaction, an orphan and a pre-enable response (a response
  whose ID had no address since the enable has no entry). Only a handshake changes the table,
  so the wait cycles of a beat and its handshake name the same entry.
* ``wr_aw_wait``, ``wr_w_ahead`` (8 bits, saturating) and ``wr_w_prog``: the write-data order
  before the cycle's handshakes: the AWs waiting for their data burst, the bursts held ahead
  of their AW (FIFO and past-bound), and a burst in progress while no AW waits. The encoder
  loads its own write-data order from them at an enable.

The bits of the entry vectors from ``MAX_OUTSTANDING`` on are always 0.

Tables, compare and age order
-----------------------------

Each direction has a table of ``MAX_OUTSTANDING`` entries. An entry holds control state (valid,
first beat seen, data pending, age row, reset) and datapath fields loaded at allocation or
update (ID, skip count, bytes, response, start time, and for reads the byte counts of the first
and later beats derived from address, size and burst). The address payload (``axi_txn_t``) of
each entry is written into an ``idl_rf_1r1w`` of ``MAX_OUTSTANDING`` words at allocation and
read once, for the done event.

**Allocation** takes the free entry of lowest index (a priority encoder on the valid bits of
the cycle, before that cycle's frees: an entry freed by a done in cycle ``u`` can be allocated
from cycle ``u + 1``).

**Age order** is an age matrix: ``older[i][j]`` is set when entry ``j`` was allocated before
entry ``i``. Allocating entry ``k`` sets row ``k`` to the valid bits of the other entries and
clears column ``k`` in every row. The selected entry of a response is the matching entry with
no older matching entry: ``sel[i] = m[i] & ~|(m & older[i])``. Since every two valid entries
are ordered, ``sel`` is one-hot or zero. There is no sequential search: the compare is
``MAX_OUTSTANDING`` parallel 8-bit equalities per direction.

**In order within an ID, out of order across IDs.** AXI4 returns the responses of one ID in
the order of its address handshakes; the oldest matching entry is the transaction a response
belongs to. Read beats of different IDs may interleave: each entry keeps its own byte count
and response.

**Forwarding.** The compare in cycle ``t`` sees the table as registered at the start of ``t``,
corrected for what stage 2 does in the same cycle:

* the entry stage 2 allocates for an address handshake of cycle ``t - 1`` matches if its ID
  equals the response's ID (it is younger than every valid entry, so it is selected only when
  no valid entry matches);
* the entry stage 2 frees (last R beat or B of cycle ``t - 1``) does not match.

Stage 2 reads and writes an entry's fields in the same cycle from its registers, so
back-to-back beats of one entry (a beat in every cycle) need no further bypass.

Reads
-----

An AR handshake allocates an entry if the read is tracked (see Full table) and emits
``rd_start`` with ``rd_start_tracked``. Each R beat whose ID selects an entry adds its bytes to
the entry and folds its response; the beat with ``rlast`` emits ``rd_done`` with the payload
recorded at the start, the bytes, the response and the latency, and frees the entry.
An entry that has delivered a beat but not its last keeps the read burst open.

Writes and write data before its address
----------------------------------------

An AW handshake allocates an entry if the write is tracked and emits ``wr_start``; the B
handshake whose ID selects an entry emits ``wr_done`` and frees it.

W beats carry no ID: the data bursts belong to the AW handshakes in AW order (AXI4 has no
write interleaving), the ``n``-th burst ended by ``wlast`` to the ``n``-th AW, untracked ones
included. A burst's data may start, and end, before its AW, by any number of beats and by
several bursts. The tracker keeps:

* an accumulator of the bytes of the burst in progress (any length);
* the count of AWs whose burst has not ended (AW ahead of W), with a sequence number of
  ``SEQ_W = 5`` bits in each write entry that waits for its burst;
* a FIFO of ``W_EARLY`` byte counts of bursts that ended before their AW (W ahead of AW), and a
  count of such bursts past the FIFO's bound.

Both counts saturate at 255, beyond which the byte counts of later writes are wrong until the
write direction has nothing outstanding.

At most one of the two counts is nonzero. When a burst ends (``wlast``):

* if an AW is waiting for it, its bytes are written into the entry whose sequence number is
  that of the burst (a parallel compare over the waiting entries); if that AW was untracked,
  the bytes are dropped;
* if an AW of the same cycle is the burst's own (no AW waiting, no early burst held), the new
  entry is allocated with the burst's bytes;
* otherwise the burst is early: its bytes enter the FIFO, or, with the FIFO full or bursts
  already past the bound, the past-bound count rises.

When an AW arrives while early bursts are held, it takes the oldest: the FIFO's head while the
FIFO holds one, else one past-bound burst, whose bytes are unknown: that write's
``wr_done_bytes`` is 0. Order is kept past the bound because a burst goes into the FIFO only
while no burst is past the bound, so every held burst is older than every past-bound one.
**Bound**: ``W_EARLY`` completed bursts ahead of their AWs are counted exactly; from the
``W_EARLY + 1``-th on, until the AWs catch up, the bursts' writes report 0 bytes. Beats of the
burst in progress are never lost.

**Early write response.** A B that selects a tracked entry (skip count 0) whose data burst
has not ended, that is, whose entry still waits for the ``WLAST`` of its burst at the start of
the B's update stage, is a write response before the last beat of its write data: an AXI4
protocol violation (the slave may raise ``BVALID`` only after the ``WLAST`` handshake, so a
``WLAST`` in the same cycle as the B counts as not before it). It completes the write: the
done event is emitted with ``wr_done_early`` set, ``wr_done_bytes`` 0 (an entry that waits for
its burst receives the burst's bytes only at its ``WLAST``), its response and latency, and the
entry is freed. The burst stays in the write-data order: its remaining beats and its ``WLAST``
still belong to that AW, and their bytes are dropped. ``err_o`` pulses with the done event. A
B that belongs to an untracked write (or to an older untracked write, by the skip count) is
never flagged early: the tracker records no data state for untracked writes.

Full table and untracked transactions
-------------------------------------

A start is **tracked** when, before the events of its cycle, its direction has a free entry
and no untracked transaction of that direction is outstanding without an ID record (see
below). Otherwise it is untracked: ``rd_start_tracked`` / ``wr_start_tracked`` is low, no entry
is allocated and no done event follows.

AXI4 answers the transactions of one ID in order, so a response may belong to an untracked
transaction that is older than a tracked one of the same ID. Each direction therefore keeps
an **untracked-ID table** of ``max(MAX_OUTSTANDING, 4)`` entries {ID, count} (the number of
untracked transactions of that ID outstanding, up to 255), and each tracked entry a **skip
count**: the untracked transactions of its ID outstanding when it was allocated (after the
completions of that cycle). A response of ID ``x``:

* selects the oldest tracked entry of ``x``, as above. If its skip count is 0, the response is
  the entry's (beat update, done). If it is nonzero, the response belongs to an older
  untracked transaction: the entry is not changed; a last R beat or a B lowers the count of
  ``x`` in the untracked-ID table and the skip count of every tracked entry of ``x`` by one.
  (Skip counts do not decrease with age within an ID, so the oldest entry's count is the
  smallest.)
* with no tracked entry of ``x``, belongs to an untracked transaction when ``x`` has a count in
  the table (a last beat or a B lowers it; an entry whose count reaches 0 is freed), or when
  the overflow count below is nonzero (a last beat or a B lowers that). Otherwise it is an
  orphan.

An untracked start whose ID has no table entry takes the lowest free one. When the table is
full (more IDs with untracked transactions than entries), or the ID's count is at 255, the
start goes to one **overflow count** (255 at most) instead. The table, like the tracked
tables (Allocation above), is taken as it was before the completions of the start's cycle:

* an entry that the last untracked completion of its ID frees in cycle ``u`` is free for
  another ID from cycle ``u + 1``; a start of a new ID in cycle ``u`` that finds no other free
  entry goes to the overflow count;
* a start of the same ID in cycle ``u`` keeps that entry (its count stays 1);
* the ID's count at 255 and the overflow count at 255 are also taken before that cycle's
  completion (a start that finds the overflow count at 255 is counted nowhere).

The overflow count records no ID: while it is nonzero every start of the direction is
untracked, so no tracked entry can be younger than an untracked transaction of unknown ID,
and a response with neither a tracked entry nor a table entry is taken for such a
transaction rather than flagged as an orphan. Tracking resumes when
the overflow count drains. So the tracker follows every transaction it has room for, and
responses are attributed exactly, as long as no more than ``max(MAX_OUTSTANDING, 4)`` IDs have
untracked transactions at once.

Orphans and protocol errors
---------------------------

An R beat (any beat of a burst) or a B response that matches no tracked entry and no
untracked-ID entry while its direction's overflow count is zero, and that is not a pre-enable
response (Enable during traffic), is an **orphan**: ``rd_orphan`` or ``wr_orphan`` is high for
that cycle, no done event follows, and ``err_o`` pulses in the same cycle. An orphan changes no
state.

The tracker reports two protocol errors, both through ``err_o`` (one pulse per event, in the
cycle of the event at the ``evt`` outputs), which sets frame 0 ``ERR_STATUS[2]`` and the error
interrupt, and both counted and marked by the bus encoder (:doc:`bte`, Registers;
:doc:`stream`, Record encodings):

* an orphan R beat or B (``rd_orphan``, ``wr_orphan``);
* an early write response (``wr_done_valid`` with ``wr_done_early``, Writes above).

Pre-enable responses (``rd_preen``, ``wr_preen``) are not errors: they do not pulse ``err_o``.

Levels
------

``rd_occ`` / ``wr_occ`` are the tracked entries valid after the update stage's events of the
handshakes shown in that cycle (a counter per direction, at most ``MAX_OUTSTANDING``).
``rd_burst_open`` is high while a tracked read has delivered a beat but not its last, or while
an untracked read has. Each untracked-ID table entry has an open flag, set by a beat of its
ID taken for an untracked read without ``rlast`` and cleared by the last beat; since AXI4 does
not interleave the beats of one ID, only the oldest read of an ID can be partly delivered and
the flag is exact. Beats taken for untracked reads counted in the overflow count (no table
entry) share one flag, exact while such bursts do not interleave (:doc:`known_issues`).
``wr_burst_open`` is high from a W beat without ``wlast`` until the beat with ``wlast``.

Latency counter
---------------

A free-running ``TXN_LAT_W``-bit cycle counter ``T`` runs in stage 2. An entry records ``T`` at
allocation and a two-bit count of the cycles with ``T`` at its maximum between allocation and
now (saturating at 2, counting the allocation cycle). At the done, with ``d = T - start`` (as an
integer): wrap count 0 gives latency ``d``; wrap count 1 with ``T < start`` gives
``d + 2^TXN_LAT_W``; otherwise the latency saturates at ``2^TXN_LAT_W - 1``. One subtractor
per direction in stage 3 replaces a counter per entry.

Enable, disable and reset
-------------------------

Reset clears every control register: valid bits, first-beat and data-pending flags, age matrix,
untracked-ID table, counters, sequence numbers, FIFO pointers, the data burst accumulator and
the pipeline's valid bits. In every cycle with ``en_i`` low the same state is cleared (except
the pipeline, which empties by itself because the capture output shows no handshake): a
handshake already inside the tracker when ``en_i`` falls still produces its events, against the
table as it was.

Enable during traffic
^^^^^^^^^^^^^^^^^^^^^

The tracker knows nothing of transactions opened before ``en_i`` rose (the **enable**: the
first cycle with ``en_i`` high after a cycle with it low, or after reset). Their responses match
no entry. With ``preen_en_i`` high the tracker classifies them as **pre-enable responses**
instead of orphans; with it low (reset value of ``BTE_SETTLE``) every such response is an
orphan, as in release 1.

State, per direction, cleared by reset and in every cycle with ``en_i`` low:

* ``addr_seen``: one bit per AXI ID value (``2^AXI_ID_W`` = 256 bits), set by every address
  handshake (AR for the read direction, AW for the write direction, tracked or untracked) of
  that ID at the capture output, at the end of its cycle. A response in cycle ``t`` reads the
  bit as registered at the start of ``t``, so it sees every address handshake of cycles before
  ``t`` (a response never comes in the cycle of its own address handshake).

and one **settle count** for the tracker: 16 bits, 0 in every cycle with ``en_i`` low, then
counting the cycles with ``en_i`` high (0 in the first such cycle), saturating at 65535. A
handshake at the capture output in cycle ``t`` is **within the settle window** when the
settle count in cycle ``t`` is below ``settle_i``. Since the capture output is one cycle behind
the tap pins, the window covers the first ``settle_i`` tap cycles that the capture took after
the enable; ``settle_i`` 0 is an empty window.

With ``preen_en_i`` high, an R beat or a B handshake in cycle ``t`` is a pre-enable response
(``rd_preen`` or ``wr_preen`` high in cycle ``t + TRK_LAT``, like an orphan event) when:

#. its ID's ``addr_seen`` bit is 0: no address of that ID since the enable, so no tracked or
   untracked transaction since the enable can own it. Such a response changes no state: it
   does not lower the overflow count of untracked transactions without an ID record (which
   counts only transactions whose addresses came after the enable); or
#. by the rules above it would be an orphan (its ID has had an address since the enable) and
   it is within the settle window.

Every other response follows the rules above; an orphan outside the window is reported. A
pre-enable response changes no state, emits no done event and no orphan event, does not pulse
``err_o``, and does not count in ``rd_burst_open``. ``preen_en_i`` and ``settle_i`` are read
in every cycle (same clock domain); software writes them while the capture is disabled.

Limits (:doc:`known_issues`): a response of a pre-enable transaction whose ID has had an
address since the enable is matched to the younger transaction of that ID (AXI4 answers one
ID in order, and the tracker cannot tell the two apart), which then completes with the older
one's beats; the younger transaction's own response is then unmatched (pre-enable within the
window, else an orphan). Write data bursts in progress at the enable or owed to earlier AWs are
given to later AWs, shifting write byte counts until the write direction has no transaction
outstanding. With ``preen_en_i`` high an orphan of an ID that has had no address since the
enable is never reported as an error, at any time after the enable.

Timing
------

Every stage is sized for 400 MHz (2.5 ns): stage 1 is a register, an 8-bit equality, a mask,
the age-matrix select (an AND and an OR of ``MAX_OUTSTANDING`` terms) and a register; stage 2
is a one-hot multiplexer, a 12-bit add and the entry registers; stage 3 is a 16-bit subtract
and saturation. The pre-enable inputs (``idl_axi_tracker_pre``, one per direction) add to
stage 1 a 256-to-1 selection of the ``addr_seen`` bits by the response ID (eight multiplexer
levels from the capture register) and a 16-bit compare of the settle count, both registered;
stage 2 takes them as two more terms of the orphan decision. The ``addr_seen`` vectors are 512
flip-flops per tap, the settle count 16. ``make synth-unit UNIT=axi_tracker`` times the capture register and the
tracker together, before placement (:doc:`synthesis`, per-unit timing). Measured once in the
main configuration (``MAX_OUTSTANDING`` 16, copy of ``rtl/`` at commit 332cd5e):
32,735 cells (6,395 flip-flops), 4,791 um2; WC worst setup slack +1543.1 ps (from the
``en_i`` port into the capture register's payload enables, with 30 % of the period as port
delay), +1674.2 ps register to register (from the AR payload in stage 1 to the untracked-ID
counts in stage 2); BC +1653.9 ps; hold with ideal clocks +94.5 ps (WC), +46.7 ps (BC). The
payload register files are flip-flops in this run (the wrapper's behavioural body). Smallest
configuration (``MAX_OUTSTANDING`` 4, copy at commit 9c05c09): 10,738 cells (2,347 flip-flops),
1,639 um2; WC +1543.1 ps (the same input path), +1796.1 ps register to register; BC
+1653.9 ps; hold +94.7 ps (WC), +46.8 ps (BC).

Checker
-------

``dv/assert/idl_axi_tracker_chk.sv`` (bound by ``dv/assert/bind_tap.sv``) checks: allocation,
selection, free and data-burst lookup vectors one-hot or zero; a freed entry valid; occupancy
never above ``MAX_OUTSTANDING`` and equal to the number of valid entries; no done event without
an outstanding tracked start of its direction (a shadow count); a done never in the same cycle
as an orphan of its direction; a pre-enable event never in the same cycle as an orphan or a
done event of its direction; ``wr_done_early`` only with ``wr_done_valid``; every done latency at
least 1; the early-burst FIFO never over ``W_EARLY``; at most one of the AW-ahead and W-ahead
counts nonzero; ``err_o`` equal to the OR of the orphans and the early write responses; and,
for the filter outputs, the owner vectors (in the compare stage and at the outputs) one-hot or
zero and within ``MAX_OUTSTANDING`` entries, ``*_start_idx`` one-hot for a tracked start and 0
for an untracked one, exactly one owner with every done event and none with an orphan or a
pre-enable response, and ``wr_aw_wait`` and ``wr_w_ahead`` never both nonzero.

What was run
------------

Verilator ``-Wall`` and slang lint of the two modules at ``MAX_OUTSTANDING`` 1, 4 and 16, the
top-level ``make lint`` (Verilator and slang) and ``make elab`` with the tracker in both
configurations, and a smoke bench (``dv/tap_smoke/tb_tap_smoke``, not in ``make
test``): random traffic on the tap pins with interleaved read beats, write data ahead of its
address (up to 3 bursts, and with ``+wlead=8 +aw_div=10`` well past ``W_EARLY``), narrow,
unaligned, WRAP and FIXED bursts, random ready, untracked transactions (up to 20 outstanding
against 1 to 16 entries) and injected orphans; every event, occupancy and burst-open level
is compared in every cycle with an expectation built from this page, from random initial
state, with the checker bound, at ``MAX_OUTSTANDING`` 1, 2, 4 and 16. With 8 and 12 IDs
against a table of 4 (``+n_ids=8 +max_out=12``, no injected orphans), 650 to 1,500 starts go
to the overflow count and every event still matches, except ``rd_burst_open`` while the
overflow count is nonzero (not compared then: :doc:`known_issues`); under that load almost no
read is tracked (9 of about 2,100 in one run), as the overflow rule says. Not exercised:
enable and reset under traffic, saturation of latency and counts. The top-level runs ``top_discovery_s`` and ``top_bus_full_s`` passed with
the checker bound. The bus encoder's unit bench (``tb_bte``) compares the events with the AXI
agent's record (:doc:`testplan`).

On the RTL with the early write response and the pre-enable classification
(``idl_axi_tracker_pre``):

* ``make lint`` and ``make elab``, both configurations: clean.
* ``tb_bte`` (``dv/bte/tests.list``, both configurations): every run passes except
  ``bte_tablefull_smallest``, xfail as before (:doc:`known_issues`). These runs leave
  ``BTE_SETTLE`` at its reset value, so they exercise the release-1 classification only.
* The top-level bus runs ``top_bus_(modes|mchg|mchg_dcap|forced|full|orphan|orphan_s7|ovf|
  reset|itrace)_m``, ``top_bus_(modes|mchg|full|ovf)_s``, ``top_noovf_mt_m`` and
  ``top_noovf_bt_m``: pass (``top_bus_itrace_fsm_m`` and ``top_noovf_4tap_info_m`` not run).
* The smoke bench ``dv/tap_smoke/tb_trk_pre_smoke`` (tracker and bus encoder, not
  in ``make test``; built by hand with ``verilator --binary``): one directed run in
  ``BMODE_MT`` with ``PREEN`` set and a 64-cycle window: a B and a two-beat read of IDs with no
  address since the enable (pre-enable), a second B of an ID inside the window (pre-enable)
  and one after it (orphan), a B before its write's ``WLAST`` (early), and an orphan with
  ``PREEN`` cleared: the event counts, ``err_o`` (3 pulses), ``BTE_PREEN_COUNT`` (4),
  ``BTE_EARLY_B_COUNT`` (1), ``BTE_ORPHAN_COUNT`` (2), ``BTE_STATUS[4]`` and each response's
  ``CYC``, item and ``XMARK`` bytes in the ``PKT_BUS`` stream match this page and
  :doc:`stream`. Random traffic with the classification on, and enabling under random traffic,
  were not run; the tests of record are written from these pages by the verification.
* Not run: ``make synth-unit UNIT=axi_tracker`` and ``UNIT=bte`` on this RTL (the timing
  figures above are from before it).
* After the top level was split into per-domain wrappers (the wiring of this change redone in
  ``idl_dbg_dom``, ``idl_ctrl_dom``, ``idl_msink_dom``, ``idl_sys_dom`` and ``idl_tap_dom``):
  ``make lint`` and ``make elab`` clean in both configurations, and 52 runs pass:
  ``jtag_(regs|reset|busy|error)``, ``pwr_(regs|core|idle|halt|race)`` (``_m`` and ``_s``),
  ``pwr_regs_pwrup_s``, ``top_msink_(kernel|flush|stop|slverr)``, ``top_bus_(modes|full|ovf)``
  (``_m`` and ``_s``), ``top_bus_orphan_m``, ``top_noovf_mt_m``, ``top_(discovery|reset|
  random_s1)``, the ``tb_reg`` runs and seven ``tb_bte`` runs.
